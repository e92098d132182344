Gain
====

The gain unit (``rft_agc``) scales each track's front-end samples by a
digital fine gain and drives the AFE control bus, which carries every
track's coarse VGA code and offset-DAC code to the AFE. With AGC_LOOP.LOOP_EN
high a gain loop moves both. During acquisition it integrates the preamble
qualifier's data-aided gain error, and afterwards the decision-directed error
of the tentative detector's word, taken at the equalizer output. When the
fine gain leaves its window the loop steps the VGA code by a factor of two
and halves or doubles the fine gain once the AFE has applied the new code.
Before acquisition, a VGA range search moves the code in fixed steps while
the preamble is clipped or too weak to see.

With LOOP_EN low the fine gain and the VGA code come straight from AGC_CFG,
and the loop state is loaded from it in every slot (see Loop state).

Ports
-----

======================= ====== ============ ==========================================
Port                    Dir    Width        Description
======================= ====== ============ ==========================================
``fe_valid``            in     1            Front-end word
``fe_track``            in     2
``fe_sample``           in     10
``fe_flags``            in     4
``fe_ofs_code``         in     8            The track's current offset-DAC code
``fe_event``            in     16           Front-end events of the word (SAT read)
``fe_dropout_active``   in     TPL          Dropout in progress, per track
``lregs_trk_ctrl``      in     32·TPL       TRK_CTRL per track (ENABLE, ADAPT_HOLD)
``lregs_agc_cfg``       in     32·TPL       AGC_CFG per track (FINE_GAIN, VGA_CODE)
``lregs_agc_loop``      in     32·TPL       AGC_LOOP per track
``tdet_valid``          in     1            Tentative detector word
``tdet_track``          in     2
``tdet_y``              in     8
``tdet_s``              in     10
``tdet_flags``          in     4
``pqual_search``        in     TPL          Armed, no preamble found yet
``pqual_acq``           in     TPL          Acquisition
``pqual_gain_load``     in     TPL          One-cycle pulse, zero-gain start
``pqual_gain``          in     10·TPL       Fine gain of the zero-gain start
``pqual_gerr_valid``    in     1            Data-aided gain error word
``pqual_gerr_track``    in     2
``pqual_gerr``          in     11           Gain error, signed
``agc_valid``           out    1            Gain word
``agc_track``           out    2
``agc_sample``          out    10           Sample after fine gain, LSB = half an ADC code
``agc_flags``           out    4            Flags of the front-end word, unchanged
``agc_gain_state``      out    32·TPL       Per track: bits 9:0 fine gain, 23:16 VGA code
``afe_valid``           out    1            One AFE code update in this cycle
``afe_track``           out    2            Slot of the track the update is for
``afe_vga``             out    8            VGA code, unsigned
``afe_offset``          out    8            Offset-DAC code, two's complement
======================= ====== ============ ==========================================

Every output is a register and is zero while the unit is in reset, except
``agc_track``, which is 3 in reset so that the slots of the gain words
advance by one from the first cycle after reset.

The track's slot
----------------

Everything the unit does for track k happens in the cycle c in which the
front-end word of slot k (valid or not) is at its input, which we call the
track's slot. The word of that cycle is scaled with the gain state as it was
before the slot. The loop reads the state and empties the pending errors in
the slot, and it writes the new state at the end of the cycle after the
slot (cycle c + 1), so the word of the next frame sees it.
``agc_gain_state`` of track k shows the state from cycle c + 2 on
(G >> 8 in bits 9:0, V in bits 23:16). It is zero after reset until the
track's first slot, and from then on shows FINE_GAIN and VGA_CODE while the
loop is off. While the loop holds (ADAPT_HOLD, a pending correction, a
flagged error) it shows the held values.

The front end's slot counts through the frame from 0 after reset, and the
unit selects the track's state with a one-hot ring of its own that follows
that count, because a select decoded from ``fe_track`` would miss the clock
on the path into the loop update. Each track also forms its own loop update
(its pending error, shifted and added to its gain, then clamped) before the
select, so the select follows the adder instead of feeding it. The checker
``rft_chk_agc`` asserts in every cycle that the ring matches ``fe_track``.
The fine gain of the word is
selected one cycle ahead, in cycle c − 1, with the ring's select of the next
slot, and registered, so the multiplier starts from a register (see Fine
gain).

Fine gain
---------

A front-end word that enters in cycle c leaves in cycle c + 1 with the same
valid bit, slot and flags, and with

.. code-block:: text

   agc_sample = sat((fe_sample * F + 2^7) >> 8, 10)

where ``>>`` is an arithmetic shift (floor) and ``sat(a, 10)`` clamps to
−512 to 511. F is the unsigned fine gain with 8 fractional bits, 0 to
1023/256. F is chosen in cycle c − 1: with ENABLE or LOOP_EN low in that
cycle it is AGC_CFG.FINE_GAIN of that cycle, and otherwise it is G >> 8,
G being the loop's gain state as the track's previous slot left it. The
state written in cycle c − 3 is already there in cycle c − 1, so this is the
same G as the slot itself reads. Only a register write in the cycle just
before the slot differs from reading in cycle c. An invalid word carries
sample zero, so it leaves as zero.

Loop state
----------

Each track keeps the following state, and all of it is loaded as shown in
every slot in which TRK_CTRL.ENABLE or AGC_LOOP.LOOP_EN is low.

========= ======= ===================================================== ========================
State     Width   Meaning                                               Loaded with the loop off
========= ======= ===================================================== ========================
G         18 u    Fine gain with 16 fractional bits                     FINE_GAIN · 2^8
V         8 u     VGA code                                              VGA_CODE
hold      7 u     Frames left until the loop may adapt again            0
dir       2       Fine gain correction still owed to a VGA step         none
short     1       The step was taken in acquisition (settle of 4)       0
dwell     8 u     Frames of the current search window                   0
clip      1       A saturated sample was seen in the search window      0
========= ======= ===================================================== ========================

Error words that arrive between two slots of a track wait in a pending
register of the track. Each source has its own.

============================ ===============================================================
Source                       Pending value
============================ ===============================================================
tentative word of track k    ``d = sgn(s) * (y − s)``, 11 bits signed, kept only if s ≠ 0,
                             \|s\| ≥ 16 · ERR_MIN, FREEZE of ``tdet_flags`` is low and
                             ``dd_on`` of track k is high (see below)
qualifier word of track k    ``pqual_gerr``
``pqual_gain_load[k]``       ``pqual_gain[k]``, sampled in the cycle of the pulse
============================ ===============================================================

ERR_MIN is the field of AGC_LOOP of track k in the cycle the word arrives.

Tentative words that come from the preamble tone are not used, for the same
reason as in the timing loop: on the tone the error is not centred where the
data-aided loop left the gain. Each track keeps a bit ``dd_on``, set after
reset, cleared in every cycle in which ``pqual_search`` or ``pqual_acq`` of
the track is high, and set by a valid tentative word of the track that
carries FLAG_PRE. That word itself is used. The qualifier puts FLAG_PRE on
the fifth bit after the preamble, so the gain loop goes over to tracking on
the sync mark.

A word that arrives in cycle a is used by the first slot of its track after
cycle a, so a word that arrives during the track's own slot waits a frame.
Every slot of the track empties all three pending registers, whether or not
it used them. A newer word of the same source replaces an older one. Both
error words are positive when the signal is too large. The qualifier
divides its error by four once its fine gear starts (:doc:`pqual`), so
ACQ_SHIFT sets the gain of the coarse part of acquisition and the fine part
runs two steps slower.

Slot algorithm
--------------

With ENABLE and LOOP_EN high, the slot of track k runs these steps in
order. ``search`` is ``pqual_search[k]``, ``acq`` is ``pqual_acq[k]`` and
``hold_hw`` is ADAPT_HOLD of TRK_CTRL, all read in cycle c. ACQ_SHIFT,
TRK_SHIFT, LAT (VGA_LATENCY), STEP (SEARCH_STEP), DWELL (SEARCH_DWELL) and
SEARCH_EN are fields of AGC_LOOP, also read in cycle c.

.. code-block:: text

   # 1. zero-gain start, or one loop update
   busy = hold > 0
   if a gain load is pending:
       G = load << 8
   elif not busy and not hold_hw and not search:
       if acq and a qualifier error e is pending:
           G = clamp(G − ((e << 16) >> ACQ_SHIFT), 0, 2^18 − 1)
       elif not acq and a tentative error d is pending:
           G = clamp(G − ((d << 16) >> TRK_SHIFT), 0, 2^18 − 1)

   # 2. fine gain correction of an earlier VGA step
   hold = hold − 1 if busy else 0
   if dir != none and hold == (4 if short else 96):
       G = G >> 1                        if dir == up
       G = min(G << 1, 2^18 − 1)         if dir == down
       dir = none

   # 3. window, checked only when no step is in progress
   settle = 4 if acq else 96
   if not busy and not hold_hw and not search:
       if G >= 5 * 2^15 and V <= 239:                 # 2.5
           V = V + 16;  dir = up;    hold = max(LAT, 1) + settle;  short = acq
       elif G < 5 * 2^13 and V >= 16:                 # 0.625
           V = V − 16;  dir = down;  hold = max(LAT, 1) + settle;  short = acq

   # 4. VGA range search
   if search and SEARCH_EN:
       clip  = clip or (SAT of fe_event in cycle c and dwell >= LAT)
       dwell = (dwell + 1) mod 256
       if dwell == DWELL:
           if clip:                     V = max(V − STEP, 0)
           elif fe_dropout_active[k]:   V = min(V + STEP, 255)
           dwell = 0;  clip = 0
   else:
       dwell = 0;  clip = 0

The track keeps the settle that the step chose in ``short``, so the
correction in step 2 lands LAT frames after the step either way.

The window runs from 0.625 to 2.5. A step up halves G, which leaves it at
1.25 or more, and a step down doubles it to less than 1.25, so after a step
the fine gain lies a factor of two inside the far edge, and a needed gain
near either edge steps once and then stays. This is the window's
hysteresis. Neither edge lies on the gain that a track 6 dB off the
nominal level needs. A track at +6 dB needs 0.5, which means that the ADC
runs at twice the nominal level, and it steps down at the zero-gain start,
whose gain stays below 0.625 even at the largest error that the qualifier
chapter gives (:doc:`pqual`). In acquisition that step holds the loop for
LAT + 4 frames only. A track at −6 dB needs 2.0 and never steps. An edge at
2.0 would make such a track step whenever the data-aided loop carries G
across it, and the transient of that step can break the gain rule of the
lock.
The test agc_lane_1 (``make test TESTS=agc_lane_1``) reads one track that
needs a fine gain of 3.2, which must step, and two that need 0.5 and 2.0,
which may step at most once.

The hold has two parts. The first, LAT frames (VGA_LATENCY, see VGA law and
code latency), ends on the first slot whose word was sampled with the new
code, where the fine gain correction lands. The second, the settle, waits
for the error words that still come from samples scaled the old way. In
acquisition these are the qualifier's data-aided words, whose interpolant
leaves the timing recovery two frames after its newest tap and reaches the
gain unit one cycle later, so 4 frames cover them. In tracking they are the
tentative words, which hold about 16 steps of the timing recovery,
equalizer and tentative detector. At a ratio of 0.24 that is 67 frames, and
96 frames cover it with the pipeline between the units. All shifts are
arithmetic, and ``<<`` on the error is exact. A DWELL of 0 gives a window of
256 frames.

For example, a track with G = 0x2_7F80 (just under 2.5) whose tentative
error is −3 at TRK_SHIFT = 10 gets G = 0x2_7F80 + 192 = 0x2_8040 in step 1.
Step 3 then raises V by 16 and sets hold to LAT + 96. LAT frames later, in
step 2, G becomes 0x1_4020, and from then on the samples are both twice as
large at the ADC and half as strongly scaled.

Weak ideal values
-----------------

The sign error gives every word the same weight, whatever the size of its
ideal value. That is right for a target such as (40, 0, −40), where every
nonzero s is ±80. A target that the statistics engine adapts is rarely that
clean. With (40, 1, −34), for example, half the nonzero words have \|s\| of
5 to 7 codes. Such a word carries almost no amplitude information, because
its y is mostly noise and the equalizer's residual ISI, yet it pulls the loop
as hard as a word of 74. The residual of those patterns is not zero on
average, so the loop settles where the large words are too large. It also
moves whenever the LMS reshapes the equalizer, because the LMS changes that
residual. ERR_MIN drops the weak words. We set it so that 16 · ERR_MIN lies
between the small and the large \|s\| of the track's target (ERR_MIN = 2 for
the target above). With ERR_MIN = 0 every word with s ≠ 0 is used.

Total gain and the equalizer
----------------------------

The gain loop holds the amplitude at the equalizer output, not the total
gain of the VGA code and the fine gain. The LMS never adapts the main tap,
but its side taps still change the equalizer's response at the target's
cursors whenever the LMS moves away from the written design. The loop then
moves the total gain to keep the output amplitude. A fine gain read at one
instant also carries the loop's own jitter, which grows with the noise in
y − s and with a smaller TRK_SHIFT. The total gain is therefore no measure
of drift, and ``make test TESTS=lms_converge`` (TRK_SHIFT = 12, noise of
8 codes, LMS on every track, ERR_MIN = 2) checks the amplitude at the
equalizer output instead. Over the test's 480 rows it moves by 3.6% to 4.5%
from its first 256-bit window.

VGA law and code latency
------------------------

We assume that the AFE's VGA gain is exponential in the code, 6.02 dB per 16
codes (0.376 dB per code), so a step of 16 codes doubles or halves the
signal at the ADC and the fine gain correction by a factor of two is exact.
The testbench's AFE model follows this law. An update sent on the AFE bus in
cycle c + 1 after the slot that changed V reaches the samples of the track
after the AFE's own latency. VGA_LATENCY must be set to the number of frames
from the slot that steps V to the first slot whose front-end word was
sampled with the new code, so that the correction in step 2 lands on that
word. A value of 0 acts as 1.

The parts of that latency are these. The new V leaves on the AFE bus in the
track's next slot, one frame after the step. The testbench's AFE model
applies a code 2 frames after the frame in which it arrives (see the
verification chapter's channel model), and the front end holds a sample 5 +
d cycles from the ADC port to the gain unit, where d (0 to 3) is the
alignment of the frame marker that the front end chapter gives. For the
track in slot k that makes VGA_LATENCY = 2 + ⌊(k + 10 + d) / 4⌋, which is 4
to 6 frames, and the loop tests set it so. An AFE with a latency of A frames
takes A − 2 frames more.

The search moves V by STEP codes without any correction of G, because it
runs before acquisition and the zero-gain start sets G afterwards. A window
ignores saturation during its first LAT frames, because those samples were
taken with the code before the step.

Freeze
------

No update of G uses an error that depends on a flagged sample. The tentative
word carries FREEZE over every equalizer word that its decision and ideal
value depend on, and the qualifier sends no gain error for a flagged
interpolant. ADAPT_HOLD stops the updates and the window steps, but not a
correction that a step still owes, nor the search. The search itself reads
the saturation events and the dropout state, so it runs on flags by design.

AFE control bus
---------------

Each track k below TPL has a record of the codes last sent to the AFE. In
the track's slot the unit sends an update if

* this is the track's first slot since reset,
* ENABLE of track k is high and was low in the track's previous slot, or
* the VGA code (VGA_CODE with LOOP_EN low, else V before the slot) or
  ``fe_ofs_code`` differs from the record.

The update appears in cycle c + 1 with ``afe_track`` = k, the VGA code and
``fe_ofs_code``, in the same cycle as the track's gain word, and the record
takes both codes. A V that the loop changes in slot c is therefore sent in
the track's next slot. In a cycle without an update the code outputs follow
the slots and carry no meaning. Slots at or above TPL never send.

Updates are sent whether the track is enabled or not, so the AFE always holds
the register values of a disabled track (the front end keeps OFS_INIT as the
offset code of a disabled track). When a track is enabled, one update is sent
in its next slot even if no code changed. After reset, each track sends one
update with VGA_CODE and OFS_INIT in its first slot.

Offset-DAC hysteresis
---------------------

The front end derives the offset code from its DC estimate. Without
hysteresis an estimate that sits near an integer toggles the code, and the AFE
bus, on every few samples. AGC_LOOP.OFS_HYST sets a hysteresis of
OFS_HYST/16 of a code, which the front end chapter applies.

Register AGC_LOOP
-----------------

The fields are given in :doc:`../interface`. Every field resets to 0, so the
loop and the search are off after reset and a track runs on AGC_CFG alone.
