Equalizer
=========

The equalizer (``rft_eq``) is a ``FIR_TAPS``-tap FIR filter at the baud rate
with a delayed LMS update of its coefficients. It filters each track's
interpolants with that track's own coefficients and hands the result to the
detector as an 8-bit sample in ADC codes. One set of ``FIR_TAPS`` multipliers
serves all tracks of the lane. Each track's delay line and coefficient set sit
in rings of four entries that advance with the words, so a multiplier always
sees the line and the coefficients of the word it works on without any track
multiplexer. The coefficient rings are the lane's coefficient file. They are
written by the register port in one stage and by the LMS update in another,
and read by the filter.

The LMS loop takes its error from the tentative detector, eight steps late,
and updates a track once per frame at most. Two constraints keep it from
fighting the other loops. The main tap is never adapted, because the gain
loop owns the amplitude. The two taps beside the main tap always receive the
same update, so their difference stays put, because the timing loop owns the
phase. The side taps still change the equalizer's response at the target's
cursors, so when the LMS moves away from the written design the gain loop
moves the total gain to hold the output amplitude (see :doc:`agc`).

Ports
-----

==================== ====== ========== ============================================
Port                 Dir    Width      Description
==================== ====== ========== ============================================
``itr_valid``        in     1          Interpolant word
``itr_track``        in     2
``itr_sample``       in     10         Interpolant, LSB = half an ADC code
``itr_flags``        in     4
``tdet_valid``       in     1          Tentative detector word
``tdet_track``       in     2
``tdet_y``           in     8          Equalized sample y of the step
``tdet_s``           in     10         Ideal value s of the step
``tdet_flags``       in     4          Flags, FREEZE is read
``lregs_trk_ctrl``   in     32·TPL     TRK_CTRL per track (ENABLE, ADAPT_HOLD)
``lregs_eq_cfg``     in     32·TPL     EQ_CFG per track (LMS_EN, STEP)
``lregs_ureg_req``   in     1          Unit register bus request, one cycle
``lregs_ureg_write`` in     1          Write when high, read when low
``lregs_ureg_track`` in     2          Track slot of the access
``lregs_ureg_addr``  in     12         Offset in the track's register block
``lregs_ureg_wdata`` in     32         Write data
``eq_reg_ack``       out    1          Access done, one cycle
``eq_reg_rdata``     out    32         Read data, valid with the ack
``eq_valid``         out    1          Equalized word
``eq_track``         out    2
``eq_y``             out    8          Equalized sample, LSB = one ADC code
``eq_flags``         out    4
==================== ====== ========== ============================================

Every output is a register and is zero while the unit is in reset.

Filter
------

Let z_k be the k-th valid interpolant of a track (10 bits, two's complement,
half-code units) and c_i the track's coefficient i (``COEF_W`` = 10 bits,
two's complement, 8 fractional bits, range −2 to 511/256). With N =
``FIR_TAPS`` and the main tap M = floor(N/2), the output for z_k is

.. code-block:: text

   acc_k = sum(c_i * z_(k-i) for i in 0 .. N-1)
   y_k   = sat((acc_k + 2^8) >> 9, 8)

where ``>>`` is an arithmetic shift (floor) and ``sat(a, 8)`` clamps to −128
to 127. The sum is exact (it needs at most 24 bits). The shift by 9 takes
away the coefficients' 8 fractional bits and the half-code unit of the
interpolant, so with the reset coefficients (c_M = 1.0, all others zero)
y_k is the interpolant rounded to ADC codes, and an interpolant that equals
an ADC sample gives back that ADC code. A half code rounds up, for example
z = 3 gives y = 2 and z = −3 gives y = −1.

Only valid words enter the delay line, and each valid input word yields
exactly one valid output word. An invalid input word leaves the line alone
and yields an invalid output word with y and flags zero. The flags of an
invalid word are ignored, because the interpolator has already carried them
into its next valid word.

The output flags of y_k are ERASE, SLIP and PRE of z_(k−M), the sample at
the main tap, and FREEZE is the OR of FREEZE over z_k to z_(k−N+1), the span
of the filter.

Latency
~~~~~~~

An input word in cycle c leaves in cycle c + 4 with its own slot. As the main
tap lags the newest tap by M words, y_k belongs to the channel sample of
z_(k−M), which is M valid words of the track plus four cycles behind the
input.

=============== ===================================================
Stage           Work
=============== ===================================================
input           Shift the word into its track's delay line
1               N products, summed in pairs
2               Pair sums added in groups of four
3               Group sums added, rounded and saturated
=============== ===================================================

LMS update
----------

The coefficients are held with ten more fractional bits than the filter
uses. We call the 20-bit value A_i the accumulator of tap i. The filter and
the register port see c_i = A_i >> 10, and the low ten bits f_i are the
fraction. The two pair taps M−1 and M+1 share one stored fraction, so f_(M−1)
= f_(M+1) always holds.

Error and regressor
~~~~~~~~~~~~~~~~~~~

The tentative detector returns the word of step j = k − D (D =
``TDET_DELAY`` = 8) eight cycles after z_k entered the equalizer, in the
track's own slot. We use the negative error, clamped to six bits:

.. code-block:: text

   q = clamp(tdet_s - tdet_y, -31, 31)

The regressor is the set of interpolants that made y_j, namely z_j to
z_(j−N+1), so each track keeps its last N + D + 1 valid interpolants with
their FREEZE flags. The extra word covers a track whose next interpolant
entered between z_k and the error word.

Arithmetic
~~~~~~~~~~

With s = EQ_CFG.STEP (0 to 7) the update of one step is

.. code-block:: text

   p_i  = q * z_(j-i)                          for i != M, 15 bits
   d_i  = (p_i + r(s)) >> s                    for i not in {M-1, M, M+1}
   p_P  = p_(M-1) + p_(M+1)                    16 bits
   d_P  = (p_P + r(s+1)) >> (s+1)              for both M-1 and M+1
   A_i' = A_i + d_i,  A_(M-1)' = A_(M-1) + d_P,  A_(M+1)' = A_(M+1) + d_P
   A_M' = A_M

where r(n) = 2^(n−1) for n ≥ 1 and r(0) = 0, so the shift rounds to the
nearest value with halves upward, and ``>>`` is arithmetic. A tap whose new
accumulator would leave −2^19 to 2^19 − 1 keeps its old accumulator. If
either pair tap would leave the range, both keep theirs.

Halving the pair sum is the projection of the gradient onto the set of
updates with d_(M−1) = d_(M+1). Because both pair taps add the same d_P to
equal fractions, the carry into c is the same for both, and
c_(M−1) − c_(M+1) never changes under LMS. Writing the pair update as
(p_(M−1) + p_(M+1)) / 2 costs one adder and no multiplier.

In real units, with coefficient C = c / 256 and interpolant x = z / 2 in ADC
codes, the update is C ← C − μ·e·x with e = y − s and μ = 2^−(17+s) per
squared ADC code. STEP = 0 is the fastest setting.

Gating
~~~~~~

A tentative word updates its track only if all of the following hold in the
cycle it arrives:

* ``tdet_valid`` is high and ``tdet_track`` is the slot at the equalizer
  input,
* EQ_CFG.LMS_EN is high and TRK_CTRL.ADAPT_HOLD is low for the track,
* FREEZE is low in ``tdet_flags`` and in every interpolant of the regressor
  z_j to z_(j−N+1),
* no FIR_COEF write of the same track is served in that cycle, and
* the unit has left its post-reset wait (see below).

Otherwise the step is skipped and no accumulator changes. STEP is taken in
the same cycle as the gating fields.

Timing
~~~~~~

An update is computed in the two cycles after its error word arrives and
written into the track's ring entry before the track's next slot. Every word
of the track that enters from the track's next slot on uses the updated
coefficients, and the word that enters in the same cycle as the error word
uses the old ones. The update therefore closes within one frame, and the
loop delay is D steps plus one frame.

=============== ===================================================
Stage           Work
=============== ===================================================
L0 (input)      Error clamp, regressor select, gating
L1              N − 1 products (6 × 10 bits), pair sum, the shift
                by four when the tap's shift is four or more
L2              The rest of the rounding shift (zero to three
                places), accumulator add and range check, written
                into the track's ring entry
=============== ===================================================

Convergence
~~~~~~~~~~~

We run the loop on a Lorentzian channel with a PW50 of 2.4 bits, 130 codes
of amplitude and 9 codes of white noise, with the target (40, 0, −40) of a
least-squares design for that channel. The start is a least-squares design
for a PW50 of 1.4 bits, scaled to the main tap of the right design because
the gain loop sets the amplitude. The tentative decisions are replaced by
the written bits. At STEP = 2 (μ = 2^−19) every track reaches 1.05 times the
mean squared error of the right design within 600 bits (350 to 600 bits on
four tracks, measured in 200-bit windows). After the first 1,000 bits a
4-state detector makes 47 errors in 59,400 bits on the adapted stream and
59 on the stream of the right design. ``make test TESTS=eq_converge``
measured these figures, and it fails if a track needs more than 1,000 bits
or the error count exceeds 1.3 times that of the right design.

The figure follows from the loop's time constants. The detuned start's
excess error lies mostly in the modes of the regressor autocorrelation with
the largest eigenvalues, and at μ = 2^−19 these have time constants 1/(μλ) of
about 130 steps on this channel. Three to four time constants take 400 to
500 bits. The slowest adapted mode has a time constant near 1,450 steps but
holds little of the excess error, and the loop delay of D steps plus one
frame is small against both. Each step of STEP doubles every time constant.

Drift against the other loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LMS loop shares the amplitude with the gain loop and the phase with the
timing loop, and over a long read neither may drift against the others. The
requirements give no figure for this, so we take it from the lock rule of
:doc:`itr`: the mean timing error within 0.05 bit of the cell centre and the
preamble sample magnitude within 5% of PRE_AMP. A track that keeps that rule
over its data stays locked, and one that leaves it has drifted too far.

On data the rule's gain part compares the equalizer output y with the ideal
value s of the tentative decisions, which are in the units of the target
just as PRE_AMP is the tone's value in those units. The least-squares ratio
Σ y·s / Σ s² over a window is 1 when the amplitude at the equalizer output
matches the target, and, unlike the mean of \|y\|, it does not move with the
mix of strong and weak ideal values in the window. The drift limits are
therefore that in every 256-bit window of the data the ratio lies within 5%
of 1 and the mean timing error within 0.05 bit of the cell centre.

The limits bound the state of the loops in each window, not the change
from the first window. A ratio that reads 0.976 in the first window and
1.032 in a later one has stayed locked throughout, while a change of 5% from
a first window at 1.04 has already left the rule. On the loop tests the
ratio of a 256-bit window scatters by about 1.5% rms around its mean, from
the gain loop's jitter at TRK_SHIFT = 12 and the noise of the estimate, so
the change between two windows alone reaches 5% now and then without any
drift. In ``make test TESTS="lms_converge lms_converge_s2 lms_converge_s3"``,
over 480 rows each, the ratio stayed within 4.1% of 1 and the mean timing
error within 0.044 bit on every track, while the change from the first
window reached 6.5% (lms_converge_s2, track 1) and 6.1% (lms_converge_s3,
track 3). Two deliberate test bugs, ERR_MIN left at 0 and TRK_SHIFT at 15
instead of 12, each made two tracks leave the limits in an 80-row version
of lms_converge (see :doc:`../verification`), and they have not been run on
the 480-row test.

Per-track state, reset and enable
---------------------------------

A track's delay line holds its last N + D + 1 valid interpolants with their
flags. It is zero after reset, and every invalid word of the track clears it
while the track is disabled (ENABLE low in the cycle the word enters), so a
track that is enabled starts from a zero line with zero flags. A valid word
is always filtered, even with ENABLE low, so the interpolants still in flight
when a track is disabled keep their outputs. The first M outputs after
enabling therefore have the flags of zero entries at the main tap.

The coefficients and fractions are configuration and survive disabling.
After reset every track has c_M = 0x100, all other coefficients zero and all
fractions zero.

Coefficient access
------------------

The coefficients are read and written over the lane's unit register bus as
FIR_COEF[i] at offset 0x100 + 4i of the track's block, for i below N. The
value sits in bits 9:0, and reads return zero in bits 31:10. The equalizer
answers every request with an offset from 0x100 to 0x13F, and ignores the
others, which belong to other units. A write to an index at or above N is
acknowledged and changes nothing, and a read of one returns zero, although
the register block refuses such offsets before they reach the unit.

An access is served in the track's own slot, which is the first cycle after
the request in which the track's word (valid or not) is at the equalizer
input. A write sets c_i and clears the fraction of tap i (for a pair tap, the
shared fraction of both). It applies from that word on, so that word and
every later word of the track use the new coefficient, and the words before
it use the old one. A read returns the coefficient that that word uses.
``eq_reg_ack`` and ``eq_reg_rdata`` follow one cycle after the serving slot,
which is two to five cycles after the request. The register block keeps
``pready`` low until then. The datapath never waits for an access.

Accesses and the LMS update meet on the coefficient file as follows.

=========================================== ====================================
Case                                        Outcome
=========================================== ====================================
Write to track T, and an error word of T    The write applies exactly. The LMS
arrives in the serving cycle                step of T is skipped for every tap
Write to track T, and an update of T from   The update was written before the
an earlier frame                            serving slot, and the write
                                            replaces it
Read of track T, and an error word of T     The read returns the value before
arrives in the serving cycle                that update
Access to track T, and an update of track U Both take place, because they touch
in the same cycle                           different ring entries
=========================================== ====================================

The register port and the LMS write a ring entry in different stages (input
and L2), so they never meet on one entry in one cycle, and a track's update
cannot reach another track's entry.

The unit holds one access at a time. The register block issues a new
request only after the ack of the previous one, at the earliest in the cycle
of that ack.

After reset the unit serves no access and runs no LMS step until the slot
field of its input has advanced by one in four consecutive cycles. The
pipelines ahead of the equalizer reset their slot fields to zero, so they
repeat a slot for a few cycles after reset, and the rings are matched to
tracks by that field. An access served earlier could land in another track's
entry. An access in the first cycles after reset is therefore acknowledged
later, at most one frame after the upstream pipeline has filled.
