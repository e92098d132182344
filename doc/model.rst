Reference model
===============

The reference model is a Python package, ``rftmodel`` in ``dv/model``, that
predicts what a lane does from the ADC samples and register writes that a
test applied. It is written from the specification alone. Every unit that the
specification fixes bit for bit is modelled bit for bit and cycle for cycle,
and the detector also has a floating-point form that sets the error-rate
target. The package needs NumPy and SciPy, and its own tests run under
pytest, all three pinned in ``dv/model/requirements.txt``.

Units
-----

Each unit of the lane is a cycle model that takes the previous unit's words
and returns its own, one word per cycle with the cycle in which the unit sends
it. ``rftmodel.lane.run_lane`` chains them for one lane. The per-track
functions in the second column run one track's words without any cycle
bookkeeping, for unit testbenches.

============ ============================== ========================================
Module       Per-track function             Follows
============ ============================== ========================================
``fe``       ``fe_track``, ``condition``    :doc:`units/fe`
``agc``      ``gain_track``                 :doc:`units/agc`
``itr``      ``itr_track``, ``farrow``      :doc:`units/itr`
``eq``       ``fir_track``                  :doc:`units/eq`
``bmu``      ``branch_metrics``             :doc:`units/sova` (branch metrics, store)
``sova``     ``acs_step``, ``sova_track``   :doc:`units/sova`, :doc:`units/sova_traceback`
``frm``      ``FramingTrack``, ``segments`` :doc:`units/frm`, :doc:`units/segbuf`
``ppp``      ``post_track``, ``energy``     :doc:`units/ppp`
``out``      ``parse_stream``               :doc:`interface`, :doc:`units/out`
``tdet``     ``tdet_track``                 :doc:`units/tdet`
``pqual``    ``QualifierTrack``             :doc:`units/pqual`
``loops``    ``LoopLane``                   The gain, timing, qualifier, equalizer
                                            and tentative detector chapters
``wfmt``     ``format_sector``,             :doc:`units/wfmt`
             ``precomp_codes``
============ ============================== ========================================

The gain loop (``agc.GainTrack``), the timing loop (``itr.LoopState``), the
preamble qualifier and the equalizer's LMS (``eq.lms_update``) close through
each other, so ``loops.LoopLane`` runs the gain unit, the timing recovery,
the qualifier, the equalizer and the tentative detector of a lane together,
one front-end word per cycle. Every word a unit sends to another carries the
cycle in which it arrives, and each unit takes it at the point its chapter
gives (a pending error of the timing loop two cycles after it arrives, a
pending error of the gain loop at the track's next slot, an LMS step in the
equalizer slot in which the tentative word arrives). With every loop off,
the lane gives the same words as the units run one after the other.
``LoopLane`` also keeps a trace per track of every interpolant's strobe time
and period, the qualifier's steps and gain loads, and each track's
coefficients, for the loop checks below.

Everything from the ADC port to the framing unit's codeword bits is exact,
including flags, skips, stuffs, restarts, parameter-store commits and the
release step of every decision. The output scheduler is modelled only as far
as it is deterministic. The model predicts the content, ERASE, sync flags and
parity of every segment, and it checks the beat layout, TUSER and the row
order of the stream. When a segment is sent, whether it is timed out and
which rows are discarded depend on backpressure and on the other tracks'
timing, so the model does not predict them. It does flag a TIMEOUT of a
segment that was complete when its row started.

The post-processor sits between framing and the segments when the lane is
run with ``post=True``. It is exact, with its delay of 68 decisions (one
cycle while it is disabled), its events and the corrected bits and
reliabilities. The write formatter model
(``wfmt.Writer``) is a cycle model of one lane's writers. It takes the
testbench's write streams as they were offered, predicts TREADY itself, and
gives every strobe with its NRZ bit and precompensation code, the gate edges
and the UNDERRUN events.

The qualifier counts the blocks of its tone search against
PRE_SEARCH.WINDOW, read three cycles after the interpolant, and a block whose
count reaches WINDOW sends ``pqual_miss`` four cycles after that interpolant
reached the qualifier. Framing raises SYNC_MISS for it with the track's next
word at the third stage, taking the pulse under the same timing as a
SECTOR_ARM pulse. A word that raises SYNC_FOUND or SYNC_MISS of its own
keeps the miss for one more frame, and a disabled track drops it.

Where the chapters leave a detail open, the models take the following reading.

* Every valid decision of an enabled track reaches the post-processor as a
  decision (``frm_dec_valid``), except the one that an arm drops. Mark,
  training and preamble decisions move its histories like codeword bits.
* The write formatter reads its layout registers at the start of a sector,
  and a track has reached its postamble, which stops TREADY, once the parity
  bit of its last codeword is chosen.
* A sector's first segment sent fixes the track's row base for the output
  comparison, as the base that the scheduler gave it, when the sector has
  no framing row of that number.
* The stream does not show where a pass of rows begins, so the order check
  assumes a new pass wherever no track's sector goes on across a segment.
  In each such pass the first track that sends a segment that is neither
  UNSYNC nor TIMEOUT is the first found track, whose row 0 lines up with
  the pass's first row F (:doc:`units/out`, Row base). A TIMEOUT of that
  track ahead of it, while the pass holds only UNSYNC segments and
  TIMEOUTs, is reported, except in a pass with OVERFLOW.
* A track that starts a new sector while its old one is queued sends the
  old rows first and then the new ones, each with the rows of its own
  sector (:doc:`units/out`, Row base). The comparison walks the model's
  segments of both sectors in that order, and it charges a TIMEOUT to the
  first model segment of its row from the next one not yet matched, looking
  no further than the next sector. A TIMEOUT of the new sector's row 1 is
  therefore never blamed on the old sector's row 1, which finished long
  before.
* A codeword decision carries ERASE or FREEZE for the post-processor's
  rule when the framing word that the post-processor receives carries it,
  including flags that framing carries over from a mark into the first
  codeword bit after it.
* The loop, statistics, preamble and write registers reset to the
  ``RESET_<NAME>`` values of ``rtl/include/rft_regmap.vh``, which the model
  reads from the header. In the same way the interpolator takes its Farrow
  coefficients from ``rtl/include/rft_itr_coef.vh``, and a model test
  checks them against the table of :doc:`units/itr`.
* The front end reads AGC_LOOP.OFS_HYST in stage 4, where the band test of
  the offset code uses it. :doc:`units/fe` names the stage of every other
  field it reads, but not of this one.

The model does not cover the AFE control bus timing, the event counters
and interrupts, or the register read path, except the FIR_COEF reads that
``check_loops.py`` checks. ``regmap`` names the TRK_STATUS fields up to
TONE_MISS (bit 9), but the model does not predict the status itself.

Floating-point detector
-----------------------

``rftmodel.floatdet`` holds the detector against which the error rate of the
design is measured. It is the same 16-state trellis with the same contexts
and branches, in floating point and without saturation or modulo arithmetic.

The branch metric is the noise-predictive form of the correlation-sensitive
metric of *Correlation-Sensitive Adaptive Sequence Detection* (Section II-B),
ln σ_c² + e_b²/σ_c², with a two-tap predictor and a bias per context. The
per-context mean and covariance of the residuals are learned from a known
training sequence, as in *Channel modeling and detector design for dynamic
mode high density probe storage* (Section III-D), and the predictor, bias and
prediction-error variance follow from them. ``ForgettingTracker`` keeps the
same statistics recursively with the forgetting factor 1 − 2^−k of the first
paper (Section III), starting each context as a running mean. The Euclidean
detector uses e_b² alone. ``bmu.store_from_statistics`` turns learned
statistics into the register values of the parameter store with the rounding
of the detector chapter, so a test can load the design with what the float
detector learned.

Long runs are cut into chunks of 4,096 steps with 96 steps of overlap on each
side, which run side by side. A decision can differ from a full-length run
only where two survivors have not merged within 96 steps.

Dump files
----------

A testbench that wants its run compared writes the files below into its test
folder. Values are decimal unless the table says otherwise, and every file
has one record per line.

========================= ==========================================================
File                      Line
========================= ==========================================================
``regs.txt``              ``# NUM_LANES TRACKS_PER_LANE FIR_TAPS`` once, then every
                          accepted APB write as ``cycle paddr pwdata`` (hex address
                          and data), where cycle is the first cycle in which the
                          units see the write
``adc_l<L>.txt``          ``cycle sample frame`` for every cycle from the end of
                          reset
``fe_l<L>.txt``,          ``cycle slot sample flags`` for every valid word
``itr_l<L>.txt``,
``eq_l<L>.txt``
``bmu_l<L>.txt``          ``cycle slot m0 ... m31`` for every valid word
``dec_l<L>.txt``          ``cycle slot bit rel y flags`` for every decision
``events_l<L>.txt``       ``cycle unit slot code`` for every event bit that the
                          front end (unit ``fe``), the timing recovery (``itr``) or
                          the framing unit (``frm``) raises
``ppp_l<L>.txt``          ``cycle slot bit rel flags bitpos row seg_flags parity``
                          for every valid post-processor word
``ppp_events_l<L>.txt``   ``cycle ppp slot code`` for every post-processor event
``wr_l<L>.txt``           ``cycle slot tvalid tready tdata tlast`` for every cycle in
                          which a track's write stream has TVALID or TREADY high
``wb_l<L>.txt``           ``cycle slot strobe nrz precomp gate`` for every strobe
                          and every change of a write gate
``out.txt``               ``cycle tdata tuser tlast`` for every accepted beat (hex
                          data and TUSER)
``written_t<G>.txt``      ``sector bits`` with the channel bits written on global
                          track G, one sector a line
``resets.txt``            ``assert release`` for every reset after the first: the
                          cycle in which ``rst_n`` falls and the first cycle out of
                          reset
``tdet_l<L>.txt``         ``cycle slot bit y s flags`` for every valid tentative
                          detector word
``truth_t<G>.txt``        ``# run_frame preamble_len sync_end`` once, then ``bit
                          start`` with the true start of every bit cell of the
                          sector in frames, for a track whose loops run.
                          sync_end is the bit after the sync mark's last bit
``loop_checks.txt``       One loop check a line (``lock``, ``acquire``, ``reads``,
                          ``lms_rate TRACK GROUP FROM_BIT``, ``drift TRACK``)
``reads.txt``             ``cycle paddr prdata`` for the FIR_COEF reads of a test,
                          with the cycle of the unit register bus request
========================= ==========================================================

The cycle of a write in ``regs.txt`` follows the write timing of
:doc:`interface`. For a transfer whose setup phase is in cycle S the
testbench logs S + 2, which is the first cycle in which a unit that samples
the register sees the new value, the cycle of the command pulses of TRK_CTRL
and TRK_PHASE_STEP, and the cycle in which FIR_COEF and the detector's
registers reach their unit. The comparison therefore needs no latency of its
own. The testbench takes S from its own drive of ``psel``, so the log does
not depend on when the design raises ``pready``. The model applies the
interface chapter's Reset rule to TRK_CTRL itself: a write that clears ENABLE
keeps it low for 32 cycles from its logged cycle, and a write that sets it
again within them takes effect at the end of those 32 cycles.

The events of each lane are compared with the model's as a set of
(cycle, unit, slot, code), so every event that a counter or an interrupt
status bit records is checked in its cycle, except those of the output
scheduler, which the model does not predict.

A reset cuts the output stream. The beats of each stretch between resets are
grouped into segments on their own, a segment whose last beats were lost to
the reset is dropped, and a model segment that was finished less than
``--settle`` cycles before the reset may be missing.

Stream comparison
-----------------

``dv/model/check_streams.py --dir TESTDIR`` replays the register writes, runs
every lane that has a stream dump from its ADC samples, and compares each
stream per track in order, value, flags and cycle. When ``out.txt`` is there
it also checks the output stream against the model's segments. It prints the
number of words compared per stream and exits with 1 on any difference, on a
missing or unreadable file, and when a dumped stream holds no word at all.
``--expect fe,itr,eq,bmu,dec,out`` names the dumps that a test must have
written. Each difference is printed as the stream, lane, track, word index,
and the expected and seen values.

When the lane dumps post-processor words (``ppp_l<L>.txt``), the comparison
runs the lane with the post-processor, compares its words and events, and
takes the segments from its output. When ``wr_l<L>.txt`` and ``wb_l<L>.txt``
are there, it runs the write formatter model on the offered streams and
compares every strobe, gate edge and TREADY cycle in order.
``dv/model/check_writer.py --dir TESTDIR`` makes only this writer comparison,
for tests that do not read.

The comparison makes the following assumptions where the specification does
not fix a detail.

* A register write is seen by a unit that samples the register in the logged
  cycle or later, and command pulses and unit register bus requests happen in
  the logged cycle. ``--image-latency``, ``--command-latency`` and
  ``--unit-bus-latency`` shift these by a number of cycles.
* The front end's slot counter is zero in cycle 0 of the dumps and in the
  first cycle after every later reset (``--slot-phase`` shifts it).
* The monitors stop one edge before the ADC log, so each lane is compared up
  to the last cycle that any of its stream dumps reached.
* The framing unit reads its layout registers in the cycle in which the
  decision enters it.
* A global register address with a non-zero track field is accepted, and the
  range check of TRK_BIT_PERIOD looks at bits 23:0 only.

Loop checks
-----------

``dv/model/check_loops.py --dir TESTDIR`` is the POST step of the loop tests.
It first runs ``check_streams.py`` and stops there if any stream differs,
because the model's loop trace stands for the design only where the streams
match. It then measures the lock of every track that has a truth file, with
the lock rule of :doc:`units/itr`: a track is locked at bit k of its
preamble when the 16 interpolants ending at bit k, and every later window up
to the sync mark's last bit, have a mean timing error within 0.05 bit of the
cell centre, a loop period within 0.1% of the true bit period, and a mean
preamble sample magnitude within 5% of PRE_AMP. Each interpolant is taken at
the cell whose centre is nearest to its strobe. The sync mark carries no
preamble samples, so for its bits we take the mean magnitude of the 16
preamble bits before the last four, whose samples already carry the mark's
intersymbol interference, and scale it by the change of the total gain
since then. The
total gain is the fine gain times 2^(V/16), with V the VGA code that the
model's gain loop held VGA_LATENCY frames earlier, which is the code that
the AFE applied to the sample. The lock bits and the track's rate go to
``lock.json``, and a
``lock`` line fails the test for a lock after bit 150, an ``acquire`` line
for a track that never locks. The other lines compare every FIR_COEF read
with the coefficient that the model's equalizer used in the serving slot,
count the tentative detector's wrong decisions of a detuned and a right
equalizer from a given bit on (the detuned group may be at most 1.3 times
worse, and the right one must make errors, or nothing was measured), and
hold the data to the lock rule (the drift limits of :doc:`units/eq`): in
every window of 256 data bits the mean timing error within 0.05 bit of the
cell centre and the least-squares ratio of the equalizer output to the
ideal values of the tentative decisions within 5% of 1. The change from the
first window is printed too.

``check_loops.py --summary OUT TEST ..`` reads the ``lock.json`` of the named
tests, ignores one older than the test's simulation log, and prints the worst
lock bit and the number of late tracks of each test and of each rate. It
fails when a test has no fresh result, when a test failed any of its own
checks, when a track never locks and when a lock comes after bit 150.
``make lock`` runs it on lock_20, lock_50, lock_80, lock_default_20,
lock_default_50, lock_default_80, gain_p6, gain_m6 and lock_ref80, each at
three seeds, on the seven lock_ref80_dc seeds, and on the worst seeds found
on the reference and sampled-target channels at −1% and +1%
(``LOCK_WORST``).

Statistics engine
-----------------

``rftmodel.stat`` is the floating-point form of the statistics engine of
:doc:`units/stat`. It keeps, per track, the 16 contexts with real moments and
the update count, and it updates them with exactly the engine's rule: the
same adapting words (a word adapts once four earlier decisions of the run
are in the history, with no FREEZE on y_k, y_k−1 and y_k−2 and with
ADAPT_HOLD and ``frm_hold`` low), the same weight 2^−j with j = min(K,
bitlen(n)) and a first update at weight 1, the known bit in place of the
detected one on training words, and the same target LMS with its commits on
every 256th word. The accumulators of the target are exact, because the
residual is an integer and the step a power of two. The solve that the store
is compared with is done in real arithmetic: p = C⁻¹b, σ² = C00 − p·b, μ and
T_b with the committed target, ADD = 16·ln(16σ²) and the weight 16/σ².
``stat.integer_solve`` is the chapter's integer solve of the pending
moments, bit for bit. The model uses it for the numerator guard only: a
solve whose numerator fits at none of the exponents 0 to 4 is singular,
with no border around the decision, because the integer steps decide it
exactly. Such a solve needs a covariance matrix that rounding has made
indefinite, so it is rare.

The model solves at the engine's solve points. A word at the engine input in
cycle t writes the pending register in cycle t + 5. The solver's turns are 7
frames long, so the track's job starts in the cycle in which the detector
input carries its slot, the frame counter is zero and the turn counter
equals the slot, once every 112 cycles after each reset (starts 29, 29, 29
and 25 cycles apart across the four slots). A solve takes the pending
moments and the committed target at its start and writes the store 24
cycles later. It holds the pending register in phases 0 to 7, so an update
whose pending write falls there is lost and the register stays empty until
the next update. After a target commit the track's turns are refresh turns
of two contexts each, in order. The first context of a turn is read in
phase 4 and written in phase 12, the second read in phase 16 and written in
phase 24. The write moves T_b of the entry that the store holds then by the
change of the target. When a commit changed P1 or P2 since the read, the
refresh writes the store's values back unchanged instead. A context reset clears the counts, drops the track's job and
updates in flight and loads the Euclidean-equivalent values of the
committed target, with ADD = ADD_E of DET_CFG (111 for the weight of 1/4),
which the detector sees in place of DET_TARGET. Where a solve lies in the
band in which the chapter lets the singular decision go either way, the
model keeps both outcomes as candidates. A write matches a float solve with
the chapter's tolerances: P1 and P2 within 2 of 64·p, ADD within 1 + g/16
of 16·ln(16σ²) and the weight within a relative 1/8 + g/256 of 16/σ², where
g = C00/σ² is the prediction gain. Below σ² = 1/4, ADD need only stay below
its value there plus 2.

Register commits (DET_COMMIT) of a track with the engine running reach the
model's store in the track's first slot after the logged request, with the
stage registers of that cycle, and one frame later when the engine writes
the track in that slot. A commit that lands in a refresh's read phase of its
context, or four cycles later, is seen after the read, so the refresh moves it
when it keeps the taps and writes it back as committed when it changes them.

``python3 dv/model/rftmodel/stat.py --dir TESTDIR`` is the POST step of the
engine tests (:doc:`verification`). It replays the register writes and
resets, where a block reset puts every register back to its reset value and
restarts the slot phase of the register commits, runs the model on the
decision words of the one engine dump
``stat_l<L>.txt`` of the test, and compares the store read back over the
register port, every store write and every SINGULAR event with it. The
engine may still write while the store is read back, so each field read is
compared with the store as it stood in the cycle of that read. By
default each write is compared with a solve of the moments as the engine's
pending register holds them, floored to 1/256 as the chapter gives, and
``--real-moments`` solves the model's real moments instead. The branch
constants of a solve are compared with T_b evaluated at the taps P1/64 and
P2/64 that the store holds, which is how the solver forms them, because a
tap that is 2 off in 64·p moves T_b by up to 4 at the largest ideal samples.
A solved entry that a refresh has moved may be half a unit further off per
refresh, which rounds once more. When the test folder holds
``stat_races.txt``, each outcome that it names (``moved``, ``kept``) must
have come from at least one register commit between a refresh's two reads.

Error rate
----------

``dv/model/ber.py --dir TESTDIR`` measures the design's bit error rate from
``dec_l<L>.txt`` and ``written_t<G>.txt`` and runs the float detectors on the
same equalized samples y. Each written sector is found in the decision stream
by correlation of its first 4,096 bits, and the first 64 bits of each sector
are left out while the detector settles. A batch detector learns its
statistics from the first 20,000 aligned bits. When the track's STAT_CFG has
CTX_EN, the model is the floating-point engine: it adapts on the batch
detector's decisions and on the known bits of the training bursts, and the
detector uses at each step the parameters that the engine's writes hold when
the step is at the detector input (decision j leaves ten cycles after the
input of step j + 104). Otherwise the model is the batch detector. Rates are
counted over the bits after the first 20,000.

The run passes when, on at least four tracks of at least 500,000 counted
bits each, the model's rate lies within a factor of two of 1e-3 and the
design's rate is at most 1.3 times the model's. A test that writes
``ber_plan.txt`` with fewer bits per track is checked on 90% of what it
planned, less the training bits, and is reported as a short run. The batch
detector's and the float Euclidean rates are printed alongside, and
``--euclid-dir`` adds the design's Euclidean-mode rate from a second run of
the same plant. ``--gain`` prints the data-dependent gain (the Euclidean
rate over the data-dependent one) of the float detectors and of the design,
per track and pooled, and fails when either pooled gain is not above 1. ``--setting`` fails when the runs did
not use the jitter of the calibration file. ``--reliability`` counts the
design's errors per 4-bit reliability value of the detector's decisions. A
value with fewer than 2,000 counted bits is reported as too few to judge,
and the check fails when fewer than two values can be judged, when the rate
rises from one judged value to the next by more than two standard errors,
or when the highest judged value does not have a lower rate than the lowest.
``--jobs`` measures that many tracks at once, and ``make ber`` passes its
JOBS.

``dv/model/ber_cal.py`` is the calibration of ``make ber-cal``. It runs
``ber_cal_l1`` (four tracks, 120,000 bits each, fixed seed) at a jitter that
it writes into the test folder, measures the learned float detector's rate
with ``ber.py``'s own functions, and takes secant steps on the log of the
rate, inside any bracket found, until the rate lies within 15% of 1e-3. It
starts at 0.12 and 0.13 bits rms and stays within 0.02 to 0.20. The
jitter, which also sets the width noise (and half of each for transitions
that follow a transition), goes to ``build/ber_setting.txt``. Nothing else
of the plant changes.

Unsolved contexts
~~~~~~~~~~~~~~~~~

A context that has not been solved weighs its error with the Euclidean
weight, which stands for the variance σ_E² = 16·2^S/M (64 for the weight of
1/4). The float detectors give it the log term of that variance, and the
engine model gives a reset context ADD_E = 16·ln(16σ_E²), so a track whose
contexts are partly solved has one scale for all of them. Without the rule
an unsolved context would have ADD = 0 next to about 100 for a solved one, a
head start of several nats per step for every path through it.

Interpolator response
---------------------

``dv/units/itr/itr_gain.py`` is the POST step of ``itr_ratios``. It runs the
model's integer interpolator on tones of amplitude 400 at every row of the
response table of :doc:`units/itr` (the preamble tones of 20, 35, 50, 65 and
80 Mb/s and the band edge at 0.3 cycles per sample) and at 64 values of μ.
For each μ it fits the gain and phase of 16 tones of random phase together,
because at a rational frequency a single tone repeats its rounding pattern
and biases the fit. The lowest and highest gain over μ must lie within 0.001
of the chapter's figures, which is the agreement the chapter states, and the
largest phase delay error within 0.0015 samples of its figure, which is
given to three places. The step fails when the table is missing, has other
rows, or places a tone anywhere but a quarter of its bit rate. The measured
figures go to ``gain.txt`` in the test folder.

======== ====== ================ ================ =====================
Where    f      Gain min, model  Gain max, model  Phase delay error
======== ====== ================ ================ =====================
20 Mb/s  0.060  0.9956           0.9993           0.0209
35 Mb/s  0.105  0.9915           0.9991           0.0114
50 Mb/s  0.150  0.9933           1.0010           0.0067
65 Mb/s  0.195  1.0025           1.0040           0.0054
80 Mb/s  0.240  0.9994           1.0086           0.0055
Edge     0.300  0.9733           0.9768           0.0059
======== ====== ================ ================ =====================

These are the figures of ``make test TESTS=itr_ratios``.

Tests of the model
------------------

``python3 -m pytest dv/model``, which ``make test`` runs before the
testbench when no test is named, checks the model against independent
computations and against the worked examples of the chapters. The Farrow
interpolator is compared with the chapter's cubic in real arithmetic within
0.67 LSB, which is what the roundings of v, t2, t1 and y can add up to, with
the chapter's example (99 at m = 0), and bit for bit with the integer
arithmetic of ``dv/model/design_farrow.py``. The strobe times are compared
with their closed form and the FIR with ``numpy.convolve``. The modulo ACS is compared with an unbounded-integer
Viterbi, the traceback's decisions with the float Viterbi, and the float
Viterbi with a brute-force search over all paths. The DC loop, dropout
detection, frame-marker realignment, stuffs and slips are checked against
their specified behaviour. The offset code is checked against hand-worked
values of the front end chapter's band rule, on updating, held and invalid
words, with a lowered OFS_HYST moving a held code in the track's next slot
and on the AFE bus one cycle after that word (``test_fe.py``). The tentative detector is checked against the
chapter's worked example, noise-free ideal values and its freeze span, and
the LMS against its rounding, range and constraint rules, and it must bring a
least-squares equalizer for a PW50 of 1.4 bits on a channel of 2.0 bits to
within 1.1 times the mean squared error of the best design with the same
main tap and pair difference (``test_loops.py``). The same file checks the
qualifier's tone sector against the angle of I and Q, the zero-phase step
against the 45° points and the zero-gain start against its float formula,
and on an ideal preamble and sync mark it checks that FLAG_PRE lands on
mark bit 4 for every start of the tone, after a flagged dropout over the
preamble's start and on the end limit, that the fine gear quarters the timing
error, that two pulled-in blocks end the coarse gear and a flagged or large
block does not, and that each gain error leaves three interpolants late and the last
three are dropped. The tone search window must close every 16·WINDOW
interpolants of a silent search, at the next block when it is lowered below
the count, never at WINDOW = 0, and restart its count at a detection and an
arming. Framing must send each miss with the track's next word, one frame
later behind a SYNC_FOUND of that word, and drop one that meets a disabled
track. It checks the timing loop's gain shifts and the hold
test's slip after 497 words at BOUND = 66, the gain window's edges, a
single step of a needed gain beyond an edge, the settle of 4 frames in
acquisition and the chapter's example of a VGA step, ``dd_on`` of the
marked tentative word, and the framing count from FLAG_PRE with and without
the qualifier. The output comparison is checked on a track whose new sector waits behind
its old one (``test_out.py``): both sectors must be in row order and compared
in order, and a TIMEOUT of the new sector's row must be judged against that
row alone. The post-processor's energies and metrics are
checked against the chapter's example (160 and 928 for the tribit at
T = (40, 32, 8), 128 for the single error at (32, 0, −32)), the review case
of a tribit decided as +++ and as +−+ against the written bits, a failing
codeword with no event above the threshold, an error across a codeword
boundary, and random codewords at four targets against a brute-force search
that scores every placement from the squared errors themselves. Of 160
codewords, those whose two best placements lie within rounding of each other
are left out, and at least 100 must remain. The
write formatter is checked against the chapter's sector length and
precompensation examples, the payload order, the tick frames f(n), every
9-bit NRZ pattern through the per-frame path, and an underrun.
The statistics engine model is checked against the chapter's moment example
(integer and real), its white-residual solve example (also through the
integer solve), a least-squares fit of coloured residuals, the singular and
either-way cases, the turn spacing,
the commit points of the target, held and training words, ADD_E against
16·ln(16σ_E²) for every weight, a refresh turn with and without a commit
that changes the taps between its reads, the chapter's refresh example, the
pending lock of a solve, and a Euclidean store that must give the float
Euclidean decisions (``test_stat.py``). The integer solve is compared bit for
bit with the separate implementation of ``dv/units/stat/stat_model.py`` on
10,000 random contexts (taps up to 2 in size, residual spreads of 0.5 to 50,
means up to 20), and where the float solve is clear of every border its taps
must lie within 1 of 64·p, also for the contexts whose numerator needs an
exponent above 0. With spreads below 0.5 and means near 20, the rounding of
M_i·M_j to 1/4096 alone moves a tap by 2/64, so those contexts are left out.
A numerator that fits no exponent must make the float solve certainly
singular. The post-processor model must leave
a failing codeword with an ERASE or FREEZE decision uncorrected, as the
chapter's example has it, and correct it when the flag is SLIP.
``check_streams.py`` and ``ber.py`` run on dumps
that the model writes itself, unchanged and with planted faults, and must
pass the first and fail the second.

Servo demodulator
-----------------

``rftmodel.servo`` predicts what each servo head of :doc:`units/servo` sends
and holds: its records in order, its LPOS words, its events and its state.
It works per transaction and does not predict the cycle in which a record
leaves the block. Widths, register offsets, reset values and record fields
come from ``rtl/include/rft_servo.vh``.

``run_model`` takes the servo sample of every cycle, the servo register
writes, the cycles of ``servo_frame`` and the resets of a test. It first cuts
each head's life into runs, from an enable to the write that disables it, a
realignment, a reset or the end of the log, with the first sample of each
run as the chapter's Conditioning section gives it. A run is one ``Head``.
The DC loop runs sample by sample, and the moving sums come from a prefix
sum of the DC-free samples. The filtered samples, the amplitude tracker and
the extremum tests are formed with NumPy for up to 4,096 windows at a time.
The pulses, the stripe pairing and the frame logic then run in Python, one
visit at a time, and a change of D makes the windows from its switch sample
on be formed again. The burst timeout and the close on time are scheduled as
the first visit that meets their condition. Times are kept as unbounded
integers and reduced modulo the stamp's width wherever the chapter reads
them, which gives the chapter's values because every difference it takes is
shorter than half the modulus. ``Head.run_reference`` steps one window at a
time with plain scalar code and serves as the check of the chunked run.

With ``exact=False`` the same code is the floating-point demodulator. It
keeps every decision of the structure (thresholds, extrema, pairing, bursts,
windows, good and bad frames) but computes in double precision with no
truncation or wrap: the DC estimate, the moving sum scaled to eight samples,
the fraction δ = p/(2q), the pulse and stripe times, the sums, the ratios
and the pitch. Its position is (r·2^16 − R0)·K/2^20 µm, the PES formula
without rounding, so the two differ only by the quantization of the design.

Where the chapter leaves a detail open, the model takes this reading.

* A register write logged in cycle c is seen by every sample of cycle c or
  later. SRV_DETECT is read at the cycle of each window's last sample, and
  SRV_FRAME_CFG, SRV_PES_K, SRV_PES_R0 and SRV_SYNC at the frame close.
* Slot 0 is expected in cycle 0 and in the first cycle out of every reset
  until the first ``servo_frame``.
* Events and records carry the cycle of the visit that closed the frame, so
  the checks below allow for the design's latency after it.
* A write to a Block register through any head's address is seen by all
  four heads. SRV_PITCH_INIT and SRV_AMP_INIT are taken at a head's enable
  only, so a later write reaches the head at its next enable. The chapter
  lets a Block write reach a running head up to four cycles late and does
  not give the cycle of a head's first visit, so the tests keep Block writes
  well clear of enables and frame closes.

Servo check
~~~~~~~~~~~

``dv/model/check_servo.py --dir TESTDIR`` is the POST step of the servo
tests. It reads the files below, runs the model and compares every record of
the stream with the model's, per head and in order, bit for bit.

======================== ==========================================================
File                     Content
======================== ==========================================================
``servo_in.txt``         The servo sample of every cycle from cycle 0, with the
                         cycles in which ``servo_frame`` is high
``regs.txt``             The register writes, of which the servo block's are used
``resets.txt``           Every reset after the first
``servo_out.txt``        Every record taken from ``m_servo_*``, with its cycle
``servo_regs_end.txt``   The servo registers read at the end of the test
``servo_expect.txt``     Optional: dropped records and LPOS words the test expects
======================== ==========================================================

A model record that is missing from the stream counts as dropped, unless its
frame closed less than 64 cycles before its head stopped or the log ended (a
frame whose record is still being formed when its head is disabled makes
none), or it is one of the last three records of a run that a block reset
ended (the reset empties the head's two FIFO entries). A record in the stream
that the model does not have fails. The dropped records are checked in two
ways. First, they must be exactly the records that a FIFO with two entries per
head drops, given the cycles in which the stream took the head's other
records: some record latency L from the model's frame close, the same for
every head and at most 256 cycles, must make every dropped record find two of
its head's records accepted and not yet taken, and every kept record find at
most one and leave after it was made. Second, the drops of every head since the last block
reset or clear must equal the block's SRV_COUNT_OVERFLOW value read at the
end, and a head's own drops must set its SRV_IRQ_STATUS.OVERFLOW. A record lost without a drop therefore fails, also
across a block reset that clears the counters. The end registers are compared
with what the model held up to 256 cycles before each read: the counters other
than OVERFLOW (the sum of every head's events, an event within 256 cycles of
a clear counting either way), SRV_LAST_LO (the last record of any head),
SRV_LPOS_WORD, SRV_PITCH and SRV_STATUS (both 0 while a head is disabled),
the LOSS, WORD and BAD_FRAME bits of SRV_IRQ_STATUS and the writable
registers. SRV_LAST_HI must be the upper half of a record that the model
held at the SRV_LAST_LO read before it in the file, with the lower half that
read returned, and is not predicted without such a read. A block reset clears the model's counters, status,
SRV_LAST and SRV_LPOS_WORD. When ``servo_expect.txt`` lists the pattern's LPOS
words, every word the model finds must be the next of them in each data bit
that was not erased. Noise can erase a sync bit, so a listed word that is not
found is printed but does not fail. The script prints one line per head and
the number of records and registers compared. It exits with 1 on any
difference, on a missing, empty or unreadable file, and when no record was
compared.

Servo accuracy
~~~~~~~~~~~~~~

``dv/model/servo_accuracy.py --dir TESTDIR ...`` measures the position error
of the design and of the floating-point demodulator against the pattern
source's truth (``servo_truth_h<h>.txt``) over the valid position samples of
every head with a truth file. Each record is given the truth frame whose last
stripe the reader passed last before the record was taken (or, for the float
demodulator, made), within half a frame, and frames with a dropout are left
out. PES1 is compared with the true y at the A-B midpoint and PES2 with the
true y at the C-D midpoint, both in µm (PES/256). The rms errors are taken
over the position samples that the design and the float demodulator both give
as valid, so both see the same frames. A folder passes when the design's rms
error is at most 1.3 times the float demodulator's and the design has at least
95% as many valid samples as the float demodulator. In a folder with
``servo_words.txt`` (the LPOS runs write every SRV_LPOS_WORD read after a
WORD status bit), or whose name holds ``lpos``, the script also checks the
LPOS target. A word of the pattern (``servo_lpos_h<h>.txt``) counts when
the head made a record of each of its 36 frames in one stretch of LOCK,
and words with a removed stripe are left out. The folder fails unless at
least 100 words count, each of them was read equal to the written word,
and no other word was read. The script prints a line
per folder and a summary line, and exits with 1 when a folder fails or cannot
be read.

Tests of the servo model
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/test_servo.py`` builds the readback of ideal stripes from the
format table of the chapter (Lorentzian transitions, PW50 0.6 µm) and checks
the model against the geometry. At 1, 4 and 12 m/s in both directions and
positions from −40 to 35 µm, every record must be good, both PES within 0.1 µm
of y and the speed within half a sample of the A-to-C interval. The PES and
speed of every record must follow the chapter's formulas from the frame's
sums, computed with exact fractions, a changed K and R0 must scale PES as K·(r
− R0) does, and PES must saturate both ways. Stripe times must lie within
0.1·2^D samples of the true crossing at each D, which checks the (2^D − 1)/2
correction. LPOS words must be found in both directions with the bit of every
record equal to the bit written, an erased data bit must flag its word, and a
missing A, B, C or D burst must give exactly one bad record. Six missing B
bursts with LOSS_COUNT 3 must end LOCK on the third bad frame and lock again.
On a speed ramp from 1 to 12 m/s D must step through every value with its
hysteresis, and both PES must lie within 0.1 µm of the ratio of the true
stripe times. SEARCH must acquire with PITCH_INIT a quarter and four times the
pitch at 1 and 12 m/s. A realignment must restart every enabled head with its
sample of cycle c0 + 4 + h, a disable between two samples of a head must
restart it one sample later, and a block reset must clear the counters and
SRV_LAST. The chunked run must equal the window-by-window run across D
changes, a loss and a SRV_DETECT write, and ``check_servo.py`` must pass dumps
that the model writes, also with a drop that a stall explains and the counter
reports, and fail a flipped bit, a lost record without a drop count, a drop
that the FIFO does not explain, a wrong counter and a missing or empty file.
