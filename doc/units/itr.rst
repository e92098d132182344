Timing recovery
===============

The timing recovery unit (``rft_itr``) turns each track's samples, taken at
the fixed sample rate, into one interpolated sample per channel bit. Every
track has its own numerically controlled oscillator (NCO) that keeps the time
of the next strobe in sample periods, a history of its last seven samples and
a backlog of at most one interpolant. A shared cubic Farrow interpolator
computes the interpolants. The unit is slot-locked like the rest of the lane,
so it takes one word per cycle and sends at most one word per track and frame.

With ITR_LOOP.LOOP_EN low the strobes follow TRK_BIT_PERIOD, TRK_START_PHASE
and the one-time steps written to TRK_PHASE_STEP. With LOOP_EN high a
second-order timing loop moves them. It takes a Mueller-Muller error per
bit, data-aided from the preamble qualifier during acquisition and
decision-directed from the tentative detector afterwards, adds the
proportional term to the strobe phase and the integral term to a
per-track frequency register that replaces TRK_BIT_PERIOD. The loop also
watches for cycle slips.

Ports
-----

========================== ====== ============ ==========================================
Port                       Dir    Width        Description
========================== ====== ============ ==========================================
``agc_valid``              in     1            Gain word
``agc_track``              in     SLOT_W
``agc_sample``             in     X_W          Sample, LSB = half an ADC code
``agc_flags``              in     FLAG_W
``lregs_trk_ctrl``         in     32·TPL       TRK_CTRL per track (ENABLE, ADAPT_HOLD)
``lregs_bit_period``       in     32·TPL       TRK_BIT_PERIOD per track
``lregs_start_phase``      in     32·TPL       TRK_START_PHASE per track
``lregs_itr_loop``         in     32·TPL       ITR_LOOP per track
``lregs_itr_slip``         in     32·TPL       ITR_SLIP per track
``lregs_phase_load``       in     TPL          One-cycle PHASE_LOAD pulse per track
``lregs_phase_step_valid`` in     TPL          One-cycle TRK_PHASE_STEP write per track
``lregs_phase_step``       in     16·TPL       Step value of that write
``tdet_valid``             in     1            Tentative detector word
``tdet_track``             in     SLOT_W
``tdet_y``                 in     Y_W          Equalized sample of the decision
``tdet_s``                 in     TDET_S_W     Ideal target value of the decision
``tdet_flags``             in     FLAG_W
``pqual_search``           in     TPL          Qualifier armed, no tone yet
``pqual_acq``              in     TPL          Acquisition
``pqual_terr_valid``       in     1            Data-aided timing error word
``pqual_terr_track``       in     SLOT_W
``pqual_terr``             in     TERR_W       Timing error, signed
``pqual_terr_freeze``      in     1            The error is frozen
``pqual_step_valid``       in     TPL          Zero-phase step pulse per track
``pqual_step``             in     ADJ_W        Step in units of 2^−21 samples
``pqual_pre_mark``         in     TPL          FLAG_PRE on the track's next word
``itr_valid``              out    1            Interpolant word
``itr_track``              out    SLOT_W
``itr_sample``             out    X_W          Interpolant, LSB = half an ADC code
``itr_flags``              out    FLAG_W
``itr_event``              out    EVT_W        Event bits, only EVT_SLIP is used
``itr_event_track``        out    SLOT_W       Slot of the track the event is for
``itr_freq_state``         out    PERIOD_W·TPL Loop bit period per track
========================== ====== ============ ==========================================

Every output is a register and is zero while the unit is in reset. A word
with ``itr_valid`` low carries sample and flags zero, and ``itr_event`` is
zero in every cycle without an event.

Number formats
--------------

============== ========================== ===========================================
Quantity       Format                     Meaning
============== ========================== ===========================================
T              unsigned, 24 bits, 21 frac TRK_BIT_PERIOD bits 23:0, bit period in
                                          samples, 1.005 to 5.0
START          unsigned, 16 bits, 16 frac TRK_START_PHASE bits 15:0
STEP           signed, 16 bits, 14 frac   TRK_PHASE_STEP bits 15:0, −2 to +2 samples
ADJ            signed, 24 bits, 21 frac   Pending step of a track, −4 to +4 samples
acc            unsigned, 24 bits, 21 frac Time of the next strobe, per track
m              unsigned, 12 bits          Interpolation phase μ = m / 4096
x, y           signed, 10 bits            Samples and interpolants
============== ========================== ===========================================

Below, every time quantity is an integer in units of 2^−21 sample periods,
so T is the register value itself, START enters as START·2^5 and STEP as
STEP·2^7. The operator ``>>`` is an arithmetic shift (floor), and ``&`` a
bitwise AND on the two's complement value.

Strobe timing
-------------

The NCO counts time in samples, not in bits. After a restart, strobe k falls
at sample time

.. code-block:: text

   t_k = 1 + START / 2^16 + k * T / 2^21 + (steps applied before strobe k)

where time 0 is the first sample of the run. The interpolant of a strobe at
time t lies between samples ⌊t⌋ and ⌊t⌋ + 1, uses the six samples ⌊t⌋ − 2 to
⌊t⌋ + 3 as its taps, and has μ = frac(t). The first strobe falls between
samples 1 and 2, so its taps are the run's samples 0 to 4 and, as the oldest,
the zero that the restart left in the history. A restarted track therefore
sees silence before its run.

We keep the accumulator in sample units and add T at every strobe, so μ is
just the fraction of the accumulator. An oscillator that counted bit phase
instead would give μ only after dividing its phase by its step, and its
fraction equals μ only at a ratio of exactly 1. The sample-unit accumulator
needs no divide.

For example, at T = 0x300000 (1.5 samples, ratio 0.667) and START = 0x8000 the
strobes fall at 1.5, 3.0, 4.5, 6.0 and so on. From the run's frame 4 on, the
track's frames then repeat the pattern μ = 0.5, empty (a skip), μ = 0.

Frame algorithm
---------------

Each track keeps the following state.

============ ==================================================================
State        Content
============ ==================================================================
h[0..6]      The last seven samples, h[6] newest, and their flags hf[0..6]
acc          Time of the next strobe relative to sample n − 3, where n is the
             newest sample
backlog      Empty, or the μ of one interpolant that is still to be sent
carry        Flags that are still to be sent, three bits
run          The track has started since it was last disabled
============ ==================================================================

A track's *frame* is its input word. When the newest sample is x[n] (n counts
the valid words of the run), the *current interval* lies between x[n − 3] and
x[n − 2] (taps h[1..6]) and the *previous interval* lies between x[n − 4] and
x[n − 3] (taps h[0..5]). Each valid word of an enabled track runs the steps
below. STEP is the pending step, or 0 if there is none, and the pending step
is cleared. The conditions for a restart are given under Commands, enable
and restart.

.. code-block:: text

   # restart
   if restart:
       h = [0, 0, 0, 0, 0, 0, 0];  hf = [0, 0, 0, 0, 0, 0, 0]
       acc = 4 * 2^21 + START * 2^5
       backlog = empty;  carry = 0
   run = 1

   # history
   h = h[1..6] + [x];  hf = hf[1..6] + [f]
   carry = carry | f

   # strobes due in this frame
   a = min(acc + STEP * 2^7, 8 * 2^21 - 1)
   q[k] = a - 2^21 + k * T           for k = 0, 1, 2, 3
   D = number of k in 0..2 with q[k] < 0
   acc = q[D]

   # each due strobe k < D, in order of k
   class(q) = current   if (q >> 21) == -1
              previous  if (q >> 21) == -2
              lost      if (q >> 21) <= -3
   mu(q)    = (q & 0x1FFFFF) >> 9

   # one interpolant per frame
   queue = [backlog, if not empty, as a previous-interval entry]
           + [every due strobe that is not lost, in order of k]
   out = queue[0], or none if the queue is empty
   backlog = the current-interval entry of queue[1..], or empty
   dropped = lost strobes + entries of queue[1..] that did not become
             the backlog
   if dropped > 0:  carry = carry | SLIP;  raise EVT_SLIP
   if out:
       taps = h[0..5] for a previous-interval entry, h[1..6] otherwise
       send y = farrow(taps, mu) with flags OR(hf of taps) | carry
       carry = 0

Here q[k] + 2^21 is the position of due strobe k measured from x[n − 3], so a
current strobe lies in the current interval, a previous strobe lies one
interval back (it is late, because a negative step moved it into the past),
and a lost strobe lies two or more intervals back, beyond the history. The
limit on ``a`` only matters when large positive steps pile up, and it keeps
acc below 7 samples. For T in the legal range, q[3] is never negative, at most
one strobe of each class is due in a frame, and acc stays in 0 to 7 samples,
so it fits 24 bits.

The queue order is the order of sending. A backlog entry always comes from
the previous frame's current interval, which is this frame's previous
interval, so it uses taps h[0..5] and its own μ. This is why the history holds
seven samples: the backlog of frame n − 1 is sent in frame n from the older
six.

Skips, stuffs and slips
-----------------------

Because T is larger than one sample, a frame has at most one strobe due
unless a negative step intervenes. A frame without a due strobe and without a backlog sends
no word (valid low), which is a *skip*. At T = 1.005 a skip comes about every
200 frames, and at T = 4.17 (ratio 0.24) about three frames in four are skips.

Two strobes can be due in one frame only after a negative step, because the
step moves the next strobe into the previous interval while the strobe after
it still falls into the current one. The late strobe is sent at once from the
older six taps, and the second one (a *stuff*) becomes the backlog and is sent
in the next frame, again from the older six taps. The backlog drains at the
next frame that has no strobe of its own, so at a ratio near 1 it can stay
occupied for many frames.

A stuff that finds the backlog full cannot be sent. In that frame the unit
sends the backlog, keeps the current-interval strobe as the new backlog and
drops the late strobe. Every frame that drops one or more strobes (late or
lost) raises EVT_SLIP once, and FLAG_SLIP is set on the word sent in that
frame, or on the track's next word when the frame sends none. For example,
at T = 1.005 a step of −0.5 right after a strobe with μ = 0.3 gives the due
positions −0.195 and 0.81 in one frame: the first is sent late, the second
becomes the backlog. A step of −1.0 in the next frame makes another late
strobe while the backlog is full, so that frame drops the late strobe and
raises EVT_SLIP.

Flags
-----

The flags of an interpolant are the OR of the flags of its six taps and of
``carry``. The carry collects the flags of every input word of the track since
the track's previous output word, including the word of the frame itself,
and the SLIP bit of a dropping frame. A flagged sample that falls between two
strobes at a low ratio is therefore never lost, and a sample's flags can also
appear on the word sent in the frame in which it arrives when that word is a
backlog that does not use it as a tap. A restart clears the carry together
with the history, so the flags of samples that a restart discards are
discarded with them.

Farrow interpolator
-------------------

The interpolator is a cubic Farrow filter over six taps, x_−2 to x_3, with
the strobe between x_0 and x_1. Its coefficients are not those of a
Lagrange polynomial. They are designed for a flat response over the band
the channel uses, 0 to 0.3 cycles per sample, so the interpolant's gain and
delay hardly depend on μ. We write the cubic in d = μ − 1/2 rather than in
μ, which makes the four sub-filters symmetric (orders 0 and 2) or
antisymmetric (orders 1 and 3) about the middle of the window. Each
sub-filter then needs only three constant multiplications, on the sums or
the differences of the tap pairs.

.. code-block:: text

   e_p = x_(1+p) + x_(-p)                   for p = 0, 1, 2
   o_p = x_(1+p) - x_(-p)
   v0 = (C0_0*e_0 + C0_1*e_1 + C0_2*e_2 + 2^8) >> 9
   v1 = (C1_0*o_0 + C1_1*o_1 + C1_2*o_2 + 2^8) >> 9
   v2 = (C2_0*e_0 + C2_1*e_1 + C2_2*e_2 + 2^8) >> 9
   v3 = (C3_0*o_0 + C3_1*o_1 + C3_2*o_2 + 2^8) >> 9
   d  = m - 2048
   t2 = (v2 * 2^12 + d * v3 + 2^11) >> 12
   t1 = (v1 * 2^12 + d * t2 + 2^11) >> 12
   y  = sat((v0 * 2^12 + d * t1 + 2^14) >> 15, 10)

All values are signed integers, ``>>`` is an arithmetic shift (floor) and
``sat(a, 10)`` clamps to −512 to 511. The coefficients are in units of
2^−12, so v0 to v3, t2 and t1 carry three bits below the sample LSB, and
the last step drops them with rounding (halves up). In hardware, d is m
with its top bit inverted, read as a 12-bit signed number.

============ ====== ====== ======
Coefficient  p = 0  p = 1  p = 2
============ ====== ====== ======
C0_p         2483   −562   127
C1_p         4566   −89    3
C2_p         −1784  2339   −555
C3_p         −3248  1325   −499
============ ====== ====== ======

The table is ``rtl/include/rft_itr_coef.vh``, which
``dv/model/design_farrow.py`` writes (``python3 dv/model/design_farrow.py``,
or ``--check`` to compare the committed file with the design). The script
minimizes the largest complex error of the interpolant against the ideal
delay e^(j2πfμ) over 0 ≤ f ≤ 0.3 and every μ, with scipy's linear program,
under the constraint that the DC gain is exactly 1 for every μ. The error
between 0.05 and 0.26 cycles per sample, where the preamble tones lie,
weighs three times as much. Without that weight the error spreads evenly
at 1.3%, and the gain at the 80 Mb/s tone changes by 2.1% over μ, which
adds to the change that the alias of the tone's third harmonic brings on
the channel of the lock tests (see Lock). The script then
rounds to 2^−12 and puts the rounding residue of orders 0 and 2 on the
centre pair (C0_0 and C2_0), so that C0_0 + C0_1 + C0_2 = 2048 and
C2_0 + C2_1 + C2_2 = 0 hold exactly.

Because the filter does not interpolate, the interpolant at μ = 0 is close
to x_0 but not equal to it. For example, the taps (0, 0, 100, 100, 0, 0) give
v0 = 970, v2 = −697 and v1 = v3 = 0, so at m = 0 (d = −2048) t2 = −697,
t1 = 349 and y = (970·4096 − 2048·349 + 2^14) >> 15 = 99.

The intermediate values stay within the widths below for every 10-bit
input, so only y is saturated. The bounds are those of the tap weights at
the worst μ, which the script prints.

====== ======== ===================
Value  Width    Range
====== ======== ===================
e_p    11 bits  −1024 to 1022
o_p    11 bits  −1023 to 1023
v0     14 bits  −6344 to 6344
v1     15 bits  −9316 to 9316
v2     15 bits  −9356 to 9356
v3     15 bits  −10144 to 10144
d      12 bits  −2048 to 2047
t2     15 bits  −9358 to 9358
t1     15 bits  −10424 to 10424
y      11 bits  −794 to 794, then
                saturated to 10 bits
====== ======== ===================

Each of t2, t1 and y needs one 12 × 15-bit multiplication and one
addition, which fits a pipeline stage at 333 MHz. The sub-filters are
constant multiplications and take the stage before them.

The response of the table, with the gain and the delay errors in samples,
is as follows. The preamble tone lies at a quarter of the bit rate, so at
20 to 80 Mb/s it lies at 0.06 to 0.24 cycles per sample (83.33 MS/s). The
last column gives a four-tap cubic Lagrange interpolator for comparison.

============= ======= =============== ============ ============ ===============
Where         f       Gain over μ     Phase delay  Group delay  Lagrange gain
                                      error        error        over μ
============= ======= =============== ============ ============ ===============
20 Mb/s tone  0.060   0.9957 – 0.9993 0.021        0.010        0.9995 – 1.0000
35 Mb/s tone  0.105   0.9915 – 0.9991 0.011        0.014        0.9957 – 1.0000
50 Mb/s tone  0.150   0.9935 – 1.0008 0.007        0.028        0.9828 – 1.0000
65 Mb/s tone  0.195   1.0025 – 1.0039 0.005        0.020        0.9534 – 1.0000
80 Mb/s tone  0.240   0.9994 – 1.0086 0.006        0.030        0.8998 – 1.0000
Band edge     0.300   0.9736 – 0.9764 0.006        0.039        0.7801 – 1.0000
============= ======= =============== ============ ============ ===============

The delay errors are the largest absolute values over μ. Over μ the gain
changes by at most 1.0% anywhere from 0 to 0.3 cycles per sample and by at
most 0.9% at the preamble tones, and the group delay stays within 0.039
samples of μ. Toward the band edge the gain falls to 0.975, nearly the same
for every μ, which the equalizer takes up like any other static response.
The phase delay error at 0.06 cycles per sample is 0.021 samples, which is
0.005 bit at 20 Mb/s. The script also runs the
integer arithmetic above on tones of amplitude 400 and prints the worst gain
error over μ, which agrees with the table within 0.001. Truncating μ to 12
bits adds at most 2^−12 of a sample of timing error.

Commands, enable and restart
----------------------------

The unit reads ENABLE, TRK_BIT_PERIOD and TRK_START_PHASE of a word's track in
the cycle in which the word is at its input. The pulses ``lregs_phase_load``
and ``lregs_phase_step_valid`` may come in any cycle. Each track latches them,
and they are taken by the track's first input word in the same cycle as the
pulse or later.

* A word with ENABLE low is not processed and sends no word. It clears run,
  so the track's next valid word restarts it, and it discards a pending step
  or PHASE_LOAD.
* An invalid word (``agc_valid`` low) of an enabled track changes nothing and
  sends no word. Pending commands stay pending.
* A valid word of an enabled track restarts the track when run is 0 (the
  first valid word after ENABLE rose) or when a PHASE_LOAD is pending. It then
  applies the pending step, if any, so a step taken together with a restart
  adds to 4 + START.
* A second TRK_PHASE_STEP write before the first is taken replaces it.
* A slot at or above TPL behaves as a disabled track.
* A reset clears every track's state and every pending command, and the
  words in flight are lost.

A restart therefore starts from an empty (zero) history, and its first
interpolant comes in the run's frame 4 unless a step moves it.
TRK_BIT_PERIOD may change at any time and is used from the first word that
sees it. Values outside the legal range, which the register block refuses,
give undefined interpolants but cannot disturb other tracks.

Timing loop
-----------

Each track's loop keeps the following state next to the NCO.

====== ============================== =========================================
State  Format                         Content
====== ============================== =========================================
F      unsigned, 32 bits, 29 frac     Frequency register, the bit period in
                                      samples
S      signed, 24 bits, 21 frac       Phase correction of the current slip
                                      window, in samples
C      unsigned, 16 bits              Error words in the current window
H      unsigned, 16 bits, 16 frac     Predicted drift of the current hold, in
                                      bits
P      pending error word             valid, z (19 bits signed), frozen, acq
====== ============================== =========================================

The frame algorithm above runs unchanged, except that the strobes of a frame
use the period T_f instead of TRK_BIT_PERIOD and the phase adjustment gains
the proportional term p.

.. code-block:: text

   a = min(max(acc + ADJ + p, -2 * 2^21), 8 * 2^21 - 1)
   q[k] = a - 2^21 + k * T_f

ADJ is the pending step in units of 2^−21 samples (STEP·2^7 for a
TRK_PHASE_STEP write, the qualifier's ``pqual_step`` as it is), or 0. The
lower limit of a is never reached by a register step alone, so it changes
nothing while the loop is off. It keeps q[3] from going negative when a
large negative step meets a negative p.
A qualifier step and a register step share the one pending step, so the
later one replaces the earlier, and in the same cycle the qualifier's wins.

The flags of an output word also carry FLAG_PRE when ``pqual_pre_mark`` of
its track is high in the cycle before the word leaves. No other part of the
unit sets or carries FLAG_PRE.

Error words
~~~~~~~~~~~

The Mueller-Muller error of a pair of consecutive bits is z = y_k·s_(k−1) −
y_(k−1)·s_k, where y is the sample and s its ideal value. It is positive
when the strobes are early. The loop takes it from one of two sources,
chosen per track in the cycle the word arrives.

* While ``pqual_acq`` of the track is high, from the qualifier's data-aided
  words (``pqual_terr``, where the qualifier puts the known preamble values
  in for s and the interpolants for y). z is ``pqual_terr`` sign-extended
  and frozen is ``pqual_terr_freeze``.
* While ``pqual_acq`` and ``pqual_search`` of the track are low, from the
  tentative detector. For two consecutive valid words of the track,

  .. code-block:: text

     z      = tdet_y(k) * tdet_s(k-1) - tdet_y(k-1) * tdet_s(k)     # exact, 19 bits
     frozen = FREEZE of tdet_flags(k) or of tdet_flags(k-1)

  The previous word of a track is forgotten while its ENABLE is low, so the
  first valid word after that yields no error.

  After acquisition the words still in flight come from the preamble tone,
  where the decision-directed error is not centred on the point that the
  data-aided loop holds, and the offset differs from track to track. So a
  track takes decision-directed errors only from its first tentative word
  with FLAG_PRE on. Each track keeps a bit ``dd_on`` for this. It is cleared
  in every cycle in which ``pqual_search`` or ``pqual_acq`` of the track is
  high, set by a valid tentative word of the track whose ``tdet_flags``
  carry FLAG_PRE (that word's error is taken), and set after reset, so a
  track whose qualifier is off takes every word. The previous word of the
  pair is kept whatever ``dd_on`` is, so the marked word pairs with the
  word before it.

Words of the other source, words of a track whose ``dd_on`` is low, and
every word while ``pqual_search`` is high, are ignored. An accepted word in cycle c becomes the track's pending error,
with acq equal to ``pqual_acq``, and is taken by the track's first valid input
word in cycle c + 2 or later, in the same way as a step. A newer error
replaces a pending one. A disabled track discards its pending error, and a
restart takes it without using it.

Loop arithmetic
~~~~~~~~~~~~~~~

ITR_LOOP gives LOOP_EN and four gain shifts. KP and KI are KP_ACQ and KI_ACQ
when the taken error has acq set, else KP_TRK and KI_TRK. ``>>`` is an
arithmetic shift (floor), and clamp(v, lo, hi) limits v to [lo, hi]. Each
valid word of an enabled track runs these steps in its frame.

.. code-block:: text

   PMIN = 0x2028F6 * 2^8;  PMAX = 0xA00000 * 2^8

   if not LOOP_EN or restart:
       F = TRK_BIT_PERIOD * 2^8;  S = 0;  C = 0;  H = 0
       T_f = TRK_BIT_PERIOD;  p = 0
       pending error dropped
       done
   T_f = F >> 8
   p = 0
   if no pending error, or ADAPT_HOLD:
       pending error dropped
       done
   take the pending error (z, frozen, acq)
   if frozen:
       H = min(H + BOUND, 2^16 - 1)
       hold_slip = H >= 2^15
       if hold_slip:  H = 0
   else:
       H = 0
       p = clamp((z * 2^16) >> KP, -2^20, 2^20 - 1)        # 2^-21 samples
       F = clamp(F + ((z * 2^16) >> KI), PMIN, PMAX)        # 2^-29 samples
   if WIN != 0:
       S = clamp(S + p, -2^23, 2^23 - 1);  C = C + 1
       win_slip = S >= (T_f >> 1) or S <= -(T_f >> 1)
       if win_slip or C == 2^WIN:  S = 0;  C = 0
   if hold_slip or win_slip:  report a slip in this frame

The new F is first used by the track's next frame, so a frame's strobes use
the F that was there when the frame began. The proportional term acts in
the frame that takes the error. A slip of the loop is reported exactly like
a dropped strobe: the frame raises EVT_SLIP once (also when it drops a strobe
as well), and FLAG_SLIP goes on the frame's word or the track's next one.

``itr_freq_state`` of a track holds T_f of the track's latest valid frame,
which is TRK_BIT_PERIOD while the loop is off. It changes in cycle c + 2
for a word that enters in cycle c and is zero after reset.

With LOOP_EN low the loop adds nothing, and the unit runs the frame
algorithm above bit for bit.

Cycle slips of the loop
~~~~~~~~~~~~~~~~~~~~~~~

Two tests add to the dropped-strobe slip of the NCO.

* Window test. S sums the proportional corrections over windows of 2^WIN
  error words (ITR_SLIP.WIN, 0 turns the test off). When the sum reaches
  half a bit in either direction, the loop has pulled the strobes by about a
  bit, so a slip is reported and a new window starts. A correction that
  straddles two windows can be split and missed, so WIN should give a
  window of several loop time constants.
* Hold test. While the error words are frozen (a dropout or a thermal
  asperity), the loop holds F and cannot see its own drift. H adds
  ITR_SLIP.BOUND per frozen word, the programmed bound on the frequency
  error in units of 2^−16 (66 is 0.1%), and a slip is reported when the
  predicted drift reaches half a bit. The first unfrozen word ends the hold.
  For example, with BOUND = 66 a hold of 497 bits or more reports a slip,
  and a hold of 60 bits does not, whatever the real offset.

Loop latency
~~~~~~~~~~~~

A data-aided error comes from the interpolant of frame f, which leaves the
unit in the cycle of frame f + 2's input word. The qualifier sends its error
one cycle later, so frame f + 3 takes it and its strobes carry the
correction. The acquisition loop therefore has a delay of three frames,
which is 3ρ bits (0.7 bits at 20 Mb/s, 2.9 bits at 80 Mb/s).

A decision-directed error of interpolant k waits for the equalizer's main
tap (floor(FIR_TAPS/2) steps, 5 by default), the tentative detector's delay
(TDET_DELAY = 8 steps) and the pipeline between them (two frames), then one
more frame to be taken. The tracking loop's delay is therefore 13 bits plus
three frames, 13.7 to 15.9 bits, and the tracking gains must be small to
keep it stable.

Lock
~~~~

A track is locked when all three of these hold:

* phase: the mean timing error of the strobes, over 16 bits, is within
  0.05 bit of the ideal point,
* frequency: T_f is within 0.1% of the true bit period,
* gain: the preamble sample magnitude is within 5% of PRE_AMP.

Each part is taken over the window of the 16 interpolants that ends at the
bit judged: the mean timing error, the T_f of the last interpolant and the
mean magnitude of the interpolants (the samples' magnitude, not the total
gain). A track locks at the first bit from which this window, and every
later window up to the sync mark's last bit, meets all three limits. Past
the preamble the interpolants are no longer tone, so there the gain part
takes the mean magnitude of the 16 preamble bits before the last four (whose
samples carry the sync mark's intersymbol interference), scaled by the
change of the total gain since those bits.

The requirement is lock within 150 bits of the preamble start at ±1%
frequency offset, at 20, 50 and 80 Mb/s, and the lock must hold until the
sync mark is found. The timing part of the budget is laid out below for the
gains of the next table.

The per-bit loop gains follow from the gain shifts. For a preamble of
sample magnitude a (interpolant units) the data-aided error is
z = −π·a·τ for a timing error of τ bits, so with T the bit period in samples

.. code-block:: text

   Kp = π·a / (2^(5+KP) · T)        phase correction per bit of error, in bits
   Ki = π·a / (2^(13+KI) · T)       period correction per bit of error, in bits per bit

The slope of the decision-directed error depends on the channel, the target
and the signal level. On the Lorentzian channel of the itr_ramp test (PW50
of 1.6 bits, readback level 150 half codes, the reset equalizer, so that y
is the interpolant in ADC codes, and right decisions) it is z ≈ −777·τ
(``make test TESTS=itr_ramp`` prints it). That test closes the loop through
a stand-in for the equalizer and the tentative detector, and its slope does
not carry over to the lane.

In the lane, y is the equalizer output and s is built from the target taps,
so the slope follows the target. With random bits and an equalized response
h(t) that meets the target at the bit centres, the mean error is
z ≈ S·τ with

.. code-block:: text

   S = sum(T_i * (h'(i + 1) - h'(i - 1)) for i in 0, 1, 2)

and for ideal band-limited equalization h'(n) = sum(T_j·(−1)^(n−j)/(n − j)
for j ≠ n). The reset target (32, 0, 0) gives S = −2,048. The target
(40, 1, −34) that the top-level loop tests design for their channel gives
S = −7,300, about nine times the stand-in's slope. There, Kp = 7,300/(2^(5+KP)·T)
and Ki = 7,300/(2^(13+KI)·T), and a target of other amplitude scales S with
the square of its taps.

The recommended gains, with PRE_AMP = 128 (64 ADC codes) for acquisition and
the target (40, 1, −34) for tracking, are these. With another PRE_AMP the
acquisition's Kp and Ki scale with it, but the noise that an error word
carries into F does not, so a lower PRE_AMP is not made up by lower shifts.
The loop tests run at PRE_AMP of about 60 with the table's shifts.

======== ======== ====== ====== ====== ====== ====== ======= ====== =======
Rate     T        KP_ACQ KI_ACQ Kp     Ki     KP_TRK KI_TRK  Kp     Ki
======== ======== ====== ====== ====== ====== ====== ======= ====== =======
20 Mb/s  4.167    4      1      0.188  0.0059 12      10     0.013  0.00021
50 Mb/s  1.667    5      2      0.236  0.0074 13      11     0.017  0.00026
80 Mb/s  1.042    6      3      0.188  0.0059 14      12     0.013  0.00021
======== ======== ====== ====== ====== ====== ====== ======= ====== =======

These tracking shifts are the ones in ``dv/tests/loops.txt``. The tracking
loop's delay is 13.7 to 15.9 bits (see Loop latency), and the shifts of the
stand-in's slope, four places lower, would make it ring.

The timing budget of the lock then runs as follows, in bits from the start of
the preamble, with NBLK = 2, ACQ_LEN = 24 and a 256-bit preamble.

============= ================================================================
Bits          Step
============= ================================================================
0 to 47       Tone search. The first qualifying block starts at most 15 bits
              into the tone, so the tone is found by bit 47
48 to 51      The zero-phase step acts on the strobes of these bits, the
              zero-gain start loads the fine gain
52            First data-aided error word. The timing error is at most
              0.3 bit (1/8 bit from the phase sector and 0.01 bit per bit of
              drift over the 16 bits between the middle of the measured
              block and the first corrected strobe), the frequency error 1%
52 to 143     Coarse gear, until the pull-in test or ACQ_LEN ends it. With
              the gains of the table and the three-frame
              delay, the linearized loop (τ' = τ + ε − Kp·τ_delayed,
              ε' = ε − Ki·τ_delayed) takes at most 85 bits to hold τ within
              ±0.05 bit and ε within ±0.1% for good, at each of the three
              rates and for either sign of both errors
64 to 143     Fine gear, from the first interpolant after two pulled-in
              blocks (n = 64 at the earliest) and at the latest from
              n = 16·NBLK + 4·ACQ_LEN = 128. Kp and Ki fall to a quarter,
              the damping halves and stays above 0.55, and the loop stops
              following the interpolator's timing ripple on the tone at
              80 Mb/s (see :doc:`pqual`)
255           Last preamble bit, still under the data-aided loop
256 or 257    The qualifier's end test fires (mark bit 0 or 1 of the tests'
              sync mark), acquisition ends without a change of F or of the
              strobes
260           FLAG_PRE, on mark bit 4
about 275     The first decision-directed error, of the marked word, is
              taken 13.7 to 15.9 bits after the marked interpolant (see
              Loop latency). Until then the loop runs on F alone, and a
              period error of 0.1% would move the strobes by 0.02 bit
287           Last bit of a 32-bit sync mark
============= ================================================================

The acquisition tests (``make test TESTS="itr_acq_1 itr_acq_2 itr_acq_3"``)
run the qualifier and the timing recovery together on a Lorentzian readback
(PW50 of 1.6 bits, noise of 3 LSB) with PRE_CFG at LEN = 256, DET_BLOCKS =
1, ACQ_LEN = 24 and PRE_AMP = 128, and the recommended acquisition gains.
They measure on the unit model, which the RTL matches cycle for cycle, the
first preamble bit from which the mean timing error over 16 bits stays
within 0.05 bit and T_f within 0.1% of the true period up to the last
preamble bit. The tentative detector is not in these tests, so the tracking
loop after the preamble is not measured there.

======== ======= ================ ========================================
Rate     Speed   Timing lock bit  Test
======== ======= ================ ========================================
20 Mb/s  +1%     103              itr_acq_1
20 Mb/s  −1%     73               itr_acq_2
50 Mb/s  +1%     53               itr_acq_2
50 Mb/s  −1%     99               itr_acq_1
50 Mb/s  0       85               itr_acq_2
80 Mb/s  +1%     90               itr_acq_1
80 Mb/s  −1%     105              itr_acq_1
80 Mb/s  0       33               itr_acq_2
20 Mb/s  +1%     120              itr_acq_3
50 Mb/s  −1%     85               itr_acq_3
80 Mb/s  +1%     77               itr_acq_3
80 Mb/s  −1%     78               itr_acq_3
======== ======= ================ ========================================

In every one of these runs FLAG_PRE fell on the fifth bit after the
preamble, also after the VGA step of itr_acq_2 and after the 48-bit dropout
of itr_acq_nodata.

The fine gear matters at the top level, where the lock rule holds up to the
sync mark's last bit. The coarse gear follows the interpolator's timing
ripple on the tone at 80 Mb/s (see :doc:`pqual`) and moves T_f with it, so
it must end well before the lock is judged. It ends on the qualifier's
pull-in test, and ACQ_LEN = 24 bounds it at n = 128 (NBLK = 2). The fine gear
quarters the error, because at PRE_AMP = 148 a half still lets T_f leave the
lock rule's 0.1%.

At 80 Mb/s the preamble tone lies at 0.24 cycles per sample, where the
interpolator's gain stays between 0.999 and 1.009 over μ (see Farrow
interpolator), while a cubic Lagrange interpolator's falls from 1.0 at
μ = 0 to 0.90 at μ = 0.5. At ±1% speed μ runs through its range every 20 to
30 bits, so the 16-bit window of the lock rule keeps most of any change
with μ, and the gain loop is too slow to follow it. The sample magnitude of
the tone still changes with μ by a few percent, because of the alias of its
third harmonic (see Interpolator and the preamble loops below), and together
with the noise this takes most of the lock rule's 5% gain margin.
:doc:`../known_issues` gives the lock bits that ``make lock`` measures.

Interpolator and the preamble loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interpolator's response enters the zero-gain start, the slopes of both
timing errors, the timing that the data-aided loop settles to and the
sample magnitude that the lock rule measures. ``python3
dv/model/farrow_loops.py`` works these out with NumPy on the noiseless
preamble of the acquisition tests (the 1100 pattern through the step
response of PW50 = 1.6 bits, sampled at 83.33 MS/s) for the table and, for
comparison, a cubic Lagrange interpolator. It gives the following, each
as the range over the sample phase and μ except for the ripple.

======== ============ =============== =============== ================ =============== ======= =======
Rate     Interpolator Zero-gain ratio Data-aided      Data-aided       Tracking        Ripple  Ripple,
                                      slope / (π·a)   timing, 16-bit   slope S                 lock
                                                      mean (bit)                               tests
======== ============ =============== =============== ================ =============== ======= =======
20 Mb/s  Table        0.998 to 1.055  0.887 to 0.892  ±0.0001          −7315 to −7285  0.3%    0.2%
20 Mb/s  Lagrange     1.000 to 1.052  0.891 to 0.894  ±0.0001          −7321 to −7314  0.0%    0.1%
50 Mb/s  Table        0.999 to 1.032  0.933 to 0.941  ±0.0006          −7330 to −7306  0.2%    0.2%
50 Mb/s  Lagrange     0.997 to 1.032  0.937 to 0.943  ±0.0012          −7321 to −7071  0.8%    0.2%
80 Mb/s  Table        0.987 to 1.014  0.997 to 1.005  ±0.0083          −7159 to −6991  1.8%    2.9%
80 Mb/s  Lagrange     0.969 to 1.037  0.974 to 1.010  ±0.0012          −7321 to −5999  6.9%    1.9%
======== ============ =============== =============== ================ =============== ======= =======

The ripple is half the peak-to-peak change over the sample phase of the mean
magnitude of one preamble period at the 45° points, on this channel and on
the channel of the top-level lock tests (Lorentzian pulses 0.5 bit plus two
samples wide). The zero-gain ratio is the mean sample magnitude at the 45°
points over the magnitude that an exact I and Q of a 16-bit search block
give, so it holds the third harmonic's share and the interpolator's gain
ripple but not the ±3.4% of M or the truncated mantissa. At 80 Mb/s the
Lagrange ripple would make the measured block and the later samples differ
by up to 10%, while with the table the ratio stays within 1.4% of 1. The
zero-gain start of the acquisition tests (:doc:`pqual`) therefore differs
from PRE_AMP mostly by the bias of M and, at 20 and 50 Mb/s, the harmonic.

The data-aided slope is 0.89 to 1.01 times π·a at every rate, close enough
to z = −π·a·τ that the acquisition shifts of the gains table hold. The
tracking slope S is the formula of the decision-directed error above with h'
taken through the interpolator's response at fixed μ. With the table it
stays within 5% of the −7,300 that the tracking shifts rest on at every μ
and rate, where the Lagrange interpolator would lose up to 18% at 80 Mb/s
and μ = 0.5, so the tracking loop's gain hardly changes with μ.

At 80 Mb/s the preamble's third harmonic lies at 0.72 cycles per sample,
above half the sample rate, and the samples carry it as an alias at 0.28
cycles per sample, which no interpolator can tell from a signal there. The
alias makes the sample magnitude at the 45° points change with μ. On the
channel of the lock tests an ideal interpolator (a 32-tap windowed sinc)
shows a ripple of 2.6% (the script prints it), the table 2.9% and the
Lagrange interpolator 1.9%, because its own dip at μ = 0.5 happens to oppose
the alias there, while on the channel of the acquisition tests it adds to
it (6.9%).

The alias also moves the zero of the data-aided error. The data-aided timing
in the table is where the mean error of four consecutive words is zero,
averaged over 16 bits. The alias shifts it by up to ±0.008 bit with the
period of the μ cycle (20 to 25 bits at 80 Mb/s). With the Lagrange
interpolator the alias and the interpolator's own phase error at the tone
happen to cancel on this channel, to ±0.001 bit, although its phase error
on the tone alone is six times that of the table (±0.006 and ±0.001 bit).
The acquisition loop follows the shift and moves T_f by up to about 0.1%
with the same period, which postpones the point from which T_f stays within
0.1%. In the acquisition tests the 80 Mb/s tracks lock at bits 33 to 105
(the table above). In ``make test TESTS="itr_acq_3_s41 itr_acq_3_s42"`` the
latest 80 Mb/s locks, at bits 167 and 147, come from the track of scene 3
whose first 48 preamble bits lie under a dropout, 119 and 99 bits after
the dropout ends, and the test applies no lock target to that track.

The gain part of the lock follows the gain chapter. The data-aided gain
error runs over the same bits as the timing error, so the gain loop too
works on the tone until its end and goes over to the tentative words from
the marked word on.

Handover to tracking
~~~~~~~~~~~~~~~~~~~~

The data-aided loop runs for the whole preamble, so the handover falls
where the tone ends. It changes neither the strobes nor F: the last
data-aided word acts like any other, and the first decision-directed word is
the tentative word of the interpolant that carries FLAG_PRE, which lies
after the preamble. Every tentative word that the tracking loop takes is
therefore a word of the sync mark or of data, on which the
decision-directed error is centred where the equalizer was designed. The
gains switch from the ITR_LOOP acquisition shifts to the tracking shifts
with the first decision-directed word.

Acquisition does not end after a fixed ACQ_LEN inside the preamble,
because the tracking loop would then walk the strobes on the tone to its
own zero and pull back the frequency error that acquisition left only
slowly.

Tape-speed ramp
~~~~~~~~~~~~~~~

The loop is of second order, so a constant frequency offset leaves no phase
error and a linear speed ramp leaves a constant one. A ramp of r (relative
change of the bit period per bit) leaves τ = r / Ki. Holding τ within the
0.05 bit of the lock rule gives r ≤ 0.05·Ki, which is 1.0·10^−5 per bit at
20 and 80 Mb/s and 1.3·10^−5 at 50 Mb/s with the tracking gains above and
the slope S of the target (40, 1, −34). At 80 Mb/s that is a full 3% speed
change in about 3,000 bits (37 µs), far faster than tape speed wanders, so
the real limit is the range of F (a ratio of 0.20 to 0.995). The test
ramp_short (``make test TESTS=ramp_short``) ramps at 1.8·10^−5 per bit,
above this limit, where τ = r / Ki is about 0.09 bit. It asks for no slip
and intact rows, and it passes.

The itr_ramp test runs the tracking loop in closed loop with a stand-in for
the equalizer and the tentative detector (the word of interpolant i arrives
when interpolant i + 13 leaves, plus eight cycles, with y the interpolant in
ADC codes and s the noiseless readback at the bit centre), and the RTL
reproduces that loop cycle for cycle. On the model it measured the
following.

======== =============== ============== ================ =================
Rate     Ramp            r per bit      Worst mean τ,    Worst mean τ,
                                        256 bits         16 bits
======== =============== ============== ================ =================
80 Mb/s  +3% in 4,000    7.5·10^−6      0.035            0.063
50 Mb/s  −3% in 4,000    7.5·10^−6      0.028            0.062
20 Mb/s  +3% in 3,000    1.0·10^−5      0.041            0.063
80 Mb/s  none            0              0.018            0.045
======== =============== ============== ================ =================

No slip was reported. The 256-bit means, which show the ramp's own phase
error, stay within the lock rule's 0.05 bit. The 16-bit means also carry the
timing jitter that the noise (3 LSB) drives through Kp, and with a ramp they
exceed 0.05 bit on this channel, so the lock rule's 16-bit window is kept
for the preamble and not applied to data.

Latency and output timing
-------------------------

A word that enters in cycle c produces its output word in cycle c + 8 (two
frames), in the same slot, with ``itr_track`` equal to the input word's
track. EVT_SLIP of a frame is raised in the same cycle c + 8, with
``itr_event_track`` set to the track. A track's words leave in the order
of the queue above, at most one per frame.

The reference model ``rftmodel.itr.itr_track`` runs the frame algorithm on
the words of one track from the first word after the track was enabled. An
invalid word is ``None``, ``steps[f]`` is the step taken by the word of frame
f, and ``loads`` lists the frames that take a PHASE_LOAD. The model numbers
each output word by the input frame in whose cycle the word leaves the unit,
which is f + 2 for a word produced by frame f.

Implementation
--------------

The per-track state sits in rings of four registers that advance every cycle,
so a track's state passes the update logic once per frame and no track can
reach another track's state. The NCO update is spread over three of the four
ring stages, and the Farrow interpolator is a five-stage pipeline whose last
three stages hold one multiplication each.

====== ==================================================================
Cycle  Work
====== ==================================================================
c      Input word, register images selected by track, the error the word
       will take and its p and integral terms
c + 1  Pending commands taken, restart, a = acc + ADJ + p, T_f, F
       updated, slip window and hold sums
c + 2  q[0..3] and the class and μ of each due strobe, slip tests,
       history shift (cleared on a restart)
c + 3  Queue, backlog, carry and flags, tap select, pair sums and
       differences
c + 4  v0 to v3, and d from m
c + 5  t2
c + 6  t1
c + 7  y, saturated, into the output register (seen in cycle c + 8)
====== ==================================================================

The loop state (F, S, C, H) sits in a ring of its own beside the NCO ring.
An error word needs two cycles from the port to the pending register: the
decision-directed pair is multiplied in the first and subtracted in the
second, and the data-aided word is only registered. In cycle c the word's
slot reads its pending error, or the error entering the pending register in
that cycle, and forms p and the integral term with the gains of its own
track, so stage 1 only adds.

Verification
------------

The unit has its own testbench (``dv/units/itr/tb_itr.sv``), which drives
``rft_itr`` with four tracks of stimulus from a PRE script and compares the
outputs of every cycle (valid, slot, sample, flags, EVT_SLIP and
``itr_freq_state``) with the testbench's own cycle model of this chapter
(``dv/units/itr/itr_unit_model.py``). When a case leaves the loop, the
tentative detector and the qualifier inputs alone, the PRE script also
checks that the reference model's ``rftmodel.itr.itr_track`` and
``TimingRecovery`` give the same words and slips as the unit model. A second
testbench (``tb_acq.sv``) runs ``rft_itr`` and ``rft_pqual`` together, and
its PRE script runs the two unit models in the same closed loop. ``make
test`` runs the tests of ``dv/tests/itr.txt``, and ``make test
SIM=verilator`` runs them in Verilator.

================ ==========================================================
Test             Stimulus
================ ==========================================================
itr_ratios       One track at each ratio 0.24, 0.5, 0.96 and 0.995, with
                 flags on samples that fall between strobes
itr_mixed        The ratios shuffled over the tracks, the two ends of the
                 period range and period changes in a run
itr_stuff        Negative steps that force stuffs, stuffs with a full
                 backlog (slips), lost strobes, positive steps (skips),
                 steps in every cycle of the frame and the position limit
itr_restart      ENABLE toggling, PHASE_LOAD around the word's cycle,
                 invalid words in a run, commands of a disabled track and
                 a reset in mid-traffic with commands right after it
itr_random_N     Random periods, steps, loads, enables, flags, invalid
                 words and full-scale bursts from the seed, and one reset
itr_tracks3      The random case with three tracks per lane
itr_randinit     itr_ratios from a random initial state of the unit
itr_loop_1       The loop on every track with random error words from both
                 sources, random gains and slip fields changing in a run,
                 the loop off for a while, ADAPT_HOLD, qualifier levels,
                 zero-phase steps (one in the cycle of a register step),
                 preamble marks, a PHASE_LOAD and a reset
itr_slip         The hold test (600 frozen words with BOUND 0.1% must slip
                 once, 60 words must not) and the window test (same-sign
                 errors must slip, the same errors one per 80 words must
                 not)
itr_acq_N        Qualifier and timing recovery in closed loop on a
                 256-bit preamble and the 32-bit sync mark 0xB4D28E5A at
                 20, 50 and 80 Mb/s and ±1% speed, with the lock bit of
                 every track measured and FLAG_PRE required on the fifth
                 bit after the preamble. In itr_acq_2 the VGA code of
                 track 3 steps during the search
itr_loop_2       The random loop case on another seed
itr_loop_tracks3 The random loop case with three tracks per lane
itr_loop_rand... The random loop case from a random initial state of
                 ``rft_itr`` (itr_loop_randinit)
itr_acq_rand...  Scene 1 on another seed from a random initial state of
                 ``rft_pqual`` (itr_acq_randinit)
itr_acq_tracks3  Scene 1 with three tracks per lane
itr_acq_nodata   Two tracks with a preamble and two that read random
                 data only, where no tone may be found. The preamble of
                 track 1 starts under a 48-bit dropout, so its mark must
                 be exact after a late detection
itr_ramp         The tracking loop in closed loop through a detector
                 stand-in, following 3% speed ramps at 20, 50 and
                 80 Mb/s
================ ==========================================================

The checker ``rft_chk_itr`` is bound into every instance. It asserts that a
word leaves only for a valid word of an enabled track two frames earlier and
in its slot, that words with valid low carry zeros, that every strobe owed
in a frame is sent, kept as the backlog or dropped, that EVT_SLIP is raised
exactly in the frames that drop one and marks the frame's word with
FLAG_SLIP, that a backlog holds only a current-interval strobe of a frame
that sent a word, that the accumulator stays below 7 samples, and that with
a legal period at most one current and one late strobe are due in a frame.
For the loop it asserts that the frame's period and every track's
``itr_freq_state`` stay in the legal range, that p acts only on a taken,
unfrozen error of a track whose loop is on, and that a loop slip comes only
from half a bit of hold drift or of window sum. ``rft_chk_pqual`` holds the
qualifier's state order, the pairing of step and gain load, error words only
in acquisition and FLAG_PRE only on a marked track.

