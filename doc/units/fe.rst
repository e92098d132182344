Front end
=========

The front end (``rft_fe``) turns the lane's ADC codes into conditioned
samples. For each track it runs a DC-offset loop, whose integer part drives
the AFE's offset DAC and whose fraction is subtracted digitally, and a
quadratic correction of MR asymmetry. It flags saturated samples, thermal
asperities and dropouts, and it keeps the lane's slot order when the frame
marker moves. One datapath serves all tracks of the lane, and each track's
state sits in rings of four registers that advance with the words, so a track
only ever reads and writes its own state.

Ports
-----

===================== === ====== =============================================================
Port                  Dir Width  Description
===================== === ====== =============================================================
``adc_sample``        in  8      ADC code, two's complement
``adc_frame``         in  1      High with the sample of slot 0
``lregs_trk_ctrl``    in  32·TPL TRK_CTRL per track (ENABLE, ADAPT_HOLD, DC_LOOP_EN)
``lregs_fe_dc``       in  32·TPL FE_DC per track
``lregs_fe_asym``     in  32·TPL FE_ASYM per track
``lregs_fe_ta``       in  32·TPL FE_TA per track
``lregs_fe_dropout``  in  32·TPL FE_DROPOUT per track
``fe_valid``          out 1      Word carries a sample
``fe_track``          out 2      Slot of the word
``fe_sample``         out 10     Conditioned sample, LSB = half an ADC code, zero when invalid
``fe_flags``          out 3      ERASE, FREEZE and SLIP, zero when invalid
``fe_ofs_code``       out 8      The track's offset-DAC code after this word's update
``fe_event``          out 16     One bit per event code, for one cycle
``fe_event_track``    out 2      Slot the events belong to
``fe_ta_active``      out TPL    Thermal asperity in progress, per track
``fe_dropout_active`` out TPL    Dropout in progress, per track
===================== === ====== =============================================================

TPL is ``TRACKS_PER_LANE``. Every output is a register, and every output is
zero while the unit is in reset.

Number formats
--------------

Inside the unit a sample is held in half-code units (h), so an ADC code x is
2x h. In the formulas below, ``a >> k`` is an arithmetic right shift, that is
floor(a / 2^k), ``|a|`` is the magnitude, and ``sat(a, w)`` clamps a to the
range of a w-bit two's complement number. All other operations are exact
integer arithmetic. The widths in the table hold every value that can occur,
so no other step wraps or saturates.

======== ======== ======================================================
Name     Width    Meaning
======== ======== ======================================================
x        8 s      ADC code of the word
E        24 s     DC estimate in ADC codes with 16 fractional bits
B        18 s     Baseline, h with 8 fractional bits
V        17 u     Envelope, h with 8 fractional bits
n        8 u      Count of consecutive weak samples
ta       1        Thermal asperity in progress
do       1        Dropout in progress
xd       10 s     DC-corrected sample, h (−258 to 254)
q        17 u     xd squared
a        11 s     Asymmetry term, h
xq       10 s     Output sample, h
======== ======== ======================================================

E, B, V, n, ta and do are the per-track state.

Offset DAC
----------

Each track keeps the offset code c it last sent next to its DC estimate E,
and the residual r = E − c·2^16 is the part that the DAC cannot take. With
AGC_LOOP.OFS_HYST = 0, c is simply the integer part E >> 16 and
0 ≤ r < 2^16. We assume that the AFE subtracts the offset code
from the signal ahead of the ADC, one offset code moving the ADC input by
exactly one ADC code, so a positive code cancels a positive offset. The
testbench's AFE model implements this scale and applies a code when it
receives it on the AFE control bus, after its own latency. The front end
itself never sees that latency, because it subtracts only the residual.

Conditioning of one word
------------------------

For a valid word of a track the four stages compute the following, in this
order. Register fields are those of the word's track.

.. code-block:: text

   stage 1   rh  = (2*(E - c*2^16) + 2^15) >> 16        # round(2r / 2^16), 0 to 2
             xd  = 2*x - rh
             sat = (x == -128) or (x == 127)

   stage 2   B'  = B + ((xd * 2^8 - B) >> TA_SHIFT)
             V'  = V + ((|xd| * 2^8 - V) >> ENV_SHIFT)
             q   = xd * xd

   stage 3   ta' = |B'| >= (TA_RELEASE if ta else TA_THRESH) * 2^9
             low = V' < DO_THRESH * 2^9
             n'  = min(n + 1, 255) if low else 0
             do' = low and (do or n' >= DO_COUNT)
             a   = (ALPHA * q + 2^15) >> 16
             xq  = sat(xd - a, 10)

   stage 4   s   = DC_FAST_SHIFT if ta' else DC_SHIFT
             E'  = sat(E + xq * 2^(15 - s), 24)         # when the loop updates
             H   = OFS_HYST * 2^12
             c'  = c if c*2^16 - H <= E' < (c+1)*2^16 + H else E' >> 16

The word leaves with ``fe_sample`` = xq and ``fe_ofs_code`` = c', and
the primed values become the track's state for its next word. The DC loop
therefore closes within one frame, and the residual of sample k+1 of a
track already includes the update by sample k. The offset code of sample k reaches
the AFE one cycle after the word leaves the front end (see the gain chapter),
and the ADC samples reflect it after the AFE's latency.

Offset hysteresis
~~~~~~~~~~~~~~~~~

With OFS_HYST = 0, an estimate that sits near an integer moves the code up
and down with the noise of the loop, and every change costs a bus update and
a small step at the ADC. A hysteresis H keeps the code until E' leaves
[c − H, c + 1 + H) and then sets it to the integer part, so the code moves
only when the estimate has moved by at least H past the next integer. For
example, with OFS_HYST = 2 (H = 1/8 code) and c = 3, E' may wander from 2.875
to 4.125 codes without a change, and E' = 4.2 gives c' = 4, after which E'
must fall below 3.875 to go back. The residual then lies in −H to 1 + H, and
with H at most 3/16 of a code, rh stays in 0 to 2. Every rule that loads E'
with OFS_INIT·2^16 loads c' = OFS_INIT as well.

The band test is made on every word, also when the loop holds and E' = E
(ADAPT_HOLD, or an invalid, saturated, dropout or frame-error word). A held
estimate can fall outside its band when OFS_HYST is lowered, and the code then
moves to E >> 16 in the track's next slot. For example, with c = 4 and E =
3.9 codes held, lowering OFS_HYST from 3 to 0 gives c' = 3.

The loop integrates the output xq, not xd, because the quadratic term of an
asymmetric head adds a DC component of its own. With the loop after the
correction, E converges to the true offset, and the asymmetry correction
works on a signal centred on zero.

Asymmetry scaling
~~~~~~~~~~~~~~~~~

ALPHA (FE_ASYM bits 9:0, two's complement) weighs xd² in h with 16
fractional bits, so the correction is xq = xd − ALPHA·xd²/2^16. In ADC codes
this removes α·x² with α = ALPHA / 2^15 per code. A head whose positive and
negative peaks of amplitude A differ by the asymmetry ratio
m = (A+ − A−)/(A+ + A−) has α ≈ m/A, so

   ALPHA ≈ m · 2^15 / A.

For a half-full-scale signal (A = 64 codes), 5 % asymmetry needs ALPHA = 26
and 20 % needs ALPHA = 102. The range of ±511 covers up to 100 % at A = 64 or
25 % at A = 16, in steps of 0.2 % at A = 64. A positive ALPHA corrects
positive peaks that are too large.

DC loop control
~~~~~~~~~~~~~~~

E' is chosen by the first rule that applies:

#. the track is disabled: E' = OFS_INIT·2^16,
#. DC_LOOP_EN is low: E' = OFS_INIT·2^16,
#. the word is not valid, ADAPT_HOLD is high, or the word is flagged by
   saturation, dropout (do') or a frame error: E' = E,
#. otherwise E' = sat(E + xq·2^(15 − s), 24) as above.

OFS_INIT is an 8-bit two's complement code. Because a disabled track keeps
loading OFS_INIT, the loop starts from OFS_INIT when ENABLE rises, and with
DC_LOOP_EN low the code is OFS_INIT and the residual is zero. Note that a
thermal asperity does not hold the loop, although it flags FREEZE. During an
asperity the loop runs with the fast gain 2^−DC_FAST_SHIFT, because it must
follow the asperity's baseline. It returns to 2^−DC_SHIFT when the
asperity ends.

Thermal asperity and dropout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The baseline B is a first-order low-pass of xd. An asperity of either
polarity starts when ``|B'|`` reaches TA_THRESH codes and ends on the first word
on which ``|B'|`` is below TA_RELEASE codes. The envelope V is a low-pass of
``|xd|``. A dropout starts on the word on which the envelope has been below
DO_THRESH codes for n' ≥ DO_COUNT consecutive words, and ends on the first
word on which the envelope is at or above DO_THRESH again. The weak words
before the dropout starts are not flagged.

The filters shift with truncation toward minus infinity. A filter that
approaches its input from below therefore stops up to 2^shift units of
2^−8 h short of it, while from above it always moves by at least one unit.
Shifts up to 8 keep this offset below one h.

Flags and events
~~~~~~~~~~~~~~~~

A valid word gets ERASE and FREEZE when sat, ta' or do' holds or when it lies
in the realignment window (below). The front end never sets SLIP. The events
below are raised in the cycle in which the word leaves, with
``fe_event_track`` = ``fe_track``. Several bits can be set in one cycle.

============== ===========================================================
Event          Raised on a valid word when
============== ===========================================================
EVT_SAT        sat holds
EVT_TA         ta' holds and ta did not
EVT_DROPOUT    do' holds and do did not
EVT_FRAME_ERR  the word lies in the realignment window
============== ===========================================================

``fe_ta_active[k]`` and ``fe_dropout_active[k]`` show ta and do of track k
as of the track's latest word. They change in the cycle in which that word
leaves the unit.

Per-track state, reset and enable
---------------------------------

Reset clears every register of the unit. The ENABLE bit that applies to a
word is the one seen when the word is in stage 1, and a disabled track's
words carry valid low. While a track is disabled, every word in its slot
loads its state with E = OFS_INIT·2^16 and B = V = n = ta = do = 0, so a
track starts from that state when it is enabled. Words that are not valid for
any other reason (before the first frame marker) leave B, V, n, ta and do
unchanged. Slots at or above TPL carry valid low, their state is zero, and
their offset code is zero.

The other register fields are read in the stage that uses them (ENABLE in
stage 1, TA_SHIFT and ENV_SHIFT in stage 2, ALPHA and the thresholds in stage
3, the FE_DC fields, DC_LOOP_EN and ADAPT_HOLD in stage 4), so the words in
flight while a register changes can see either value. Stage 4 picks the DC
shift field by two select registers (fast and slow) that stage 3 loads with
the word's slot and its new ta, which keeps the slot ring's fan-out and the
ta multiplexer off the DC loop. The field itself is still read in stage 4.

Slot counter and latency
------------------------

The unit has a free-running slot counter that is zero in reset and advances
at every clock edge. Numbering the cycles so that the output word of cycle u
has slot u mod 4, the word in stage 1 in cycle u has the same slot, and it
leaves four cycles later. The counter never jumps.

Between the ADC port and stage 1 the unit keeps a delay d of 0 to 3 cycles.
A sample at the port in cycle t reaches stage 1 in cycle t + 1 + d and the
output in cycle t + 5 + d. In normal operation the marker arrives in every
frame in the expected place, d stays constant, and the k-th sample after a
marked sample belongs to slot k mod 4.

Frame marker
------------

A marker at the port in cycle t requires d = (3 − t) mod 4, which puts the
marked sample into slot 0. The new delay applies to stage 1 from cycle t + 1
on, so the marked sample itself already uses it.

After reset the unit waits for the first marker. That marker sets d without
flags or events, the words are valid from the marked sample on, and words
before it carry valid low.

Every later marker that requires a different delay realigns the lane. The
four words in stage 1 in cycles t + 1 to t + 4 form the realignment window.
They are the port samples t − d to t + 3 − d of the new delay, one per slot.
Every sample that the delay change repeats lies in this window, and so does
the next word of every track whose sample it skips. Each of these words is
flagged with ERASE and FREEZE and raises EVT_FRAME_ERR if its track is
enabled. A marker that requires the current delay changes nothing, and a
missing marker is ignored, so the unit keeps its alignment.
