Tentative detector
==================

The tentative detector (``rft_tdet``) gives the adaptive loops a bit decision
a few steps after the equalizer, much sooner than the SOVA's 100-odd steps.
It is a 4-state Euclidean Viterbi detector on the track's current target
(``stat_target``), with an eight-bit register-exchange survivor per state.
For every equalizer word of step k it sends the decision of step k − 8
together with that step's sample y and its ideal value s. The timing loop
(Mueller-Muller), the gain loop and the equalizer's LMS all take their error
from this word.

The unit is slot-locked. Path metrics, survivors, delayed samples and
counters of each track sit in rings of four registers, and a track's entry
is read and written only in its own slot, so no track's state reaches
another track.

Ports
-----

=================== ====== ========== ==============================================
Port                Dir    Width      Description
=================== ====== ========== ==============================================
``eq_valid``        in     1          Equalizer word
``eq_track``        in     2
``eq_y``            in     8          Equalized sample, signed
``eq_flags``        in     4
``lregs_trk_ctrl``  in     32·TPL     TRK_CTRL per track (ENABLE)
``stat_target``     in     32·TPL     Target per track, DET_TARGET format
``tdet_valid``      out    1          Tentative word
``tdet_track``      out    2
``tdet_bit``        out    1          Decision a(k − 8), 1 = +1
``tdet_y``          out    8          y(k − 8), signed
``tdet_s``          out    10         Ideal value of step k − 8, signed
``tdet_flags``      out    4          Flags of y(k − 8), FREEZE widened
=================== ====== ========== ==============================================

Every output is a register. A word with ``tdet_valid`` low carries bit, y, s
and flags zero. In reset every output is zero except ``tdet_track``, which
is 3, so the slots keep their order from the first cycle after reset.

Timing
------

When the equalizer word of step k of a track is at the input in cycle t, the
tentative word for step k − D of the same track leaves in cycle t + 4, in the
same slot. D = TDET_DELAY = 8 and the latency of 4 cycles is TDET_LATENCY,
both in ``rft_defs.vh``. A loop that uses the word therefore sees step k − 8
of its track one frame after step k left the equalizer.

================ =====================================================
Stage (cycle)    Work
================ =====================================================
t                Target of the word's track, eight branch errors
t + 1            Branch metrics
t + 2            Add, compare, select on the track's ring entry,
                 delay line and counters
t + 3            Best state, decision, ideal value
================ =====================================================

Trellis
-------

Bits are bipolar, a = +1 for a 1 and −1 for a 0. The state after step k is
(a_k, a_k−1), numbered 2·b_k + b_k−1 with b the binary bits. Branch
b = 4·b_k + 2·b_k−1 + b_k−2 enters state b >> 1 from state b & 3. With the
track's taps T0, T1 and T2 (DET_TARGET bits 7:0, 15:8 and 23:16, signed),
taken from ``stat_target`` in cycle t, branch b has the error and metric

.. code-block:: text

   e_b  = y_k − (a_k·T0 + a_k−1·T1 + a_k−2·T2)      exact, 11 bits
   BM_b = min(|e_b|, 127)^2                          0 to 16129, 14 bits

We saturate \|e\| at 127 to keep the squarers at 7 bits. The correct branch
rarely has an error that large, and a wrong branch that saturates still
loses against it.

Each state j has two candidates, from predecessor p0 = 2·(j & 1) and
p1 = 2·(j & 1) + 1:

.. code-block:: text

   c0 = PM[p0] + BM[2j]          c1 = PM[p1] + BM[2j + 1]
   PM'[j]   = c1 if c1 < c0 else c0            (ties take p0)
   R'[j]    = (R[p] << 1 | (j & 1)) & 0xFF     p the chosen predecessor

Path metrics are 17-bit unsigned values that wrap, and ``x < y`` means that
bit 16 of (x − y) mod 2^17 is set. Any two states share an ancestor two
steps back, so two candidates differ by at most 3·16129 < 2^16 and the
wrapped comparison is exact. There is no normalization.

R[j] is the survivor of state j. Bit 0 holds a(k−1) of the path into j and
bit 7 holds a(k−8), so bit 7 of the best state's survivor is the decision of
step k − 8.

Decision and ideal value
------------------------

After the update of step k the best state is the one with the smallest PM',
the lowest state number on a tie, using the same wrapped comparison. The
decision is

.. code-block:: text

   a(k − 8) = bit 7 of R'[best]

Each track also keeps the decisions of its two previous steps, h1 = a(k−9)
and h2 = a(k−10), as they were sent (or would have been sent during the
fill). The ideal value is

.. code-block:: text

   s = a(k−8)·T0 + h1·T1 + h2·T2

with the taps taken from ``stat_target`` in cycle t + 3. It lies in
−384 to 384 and fits ``tdet_s``. After the word, h2 = h1 and h1 = a(k−8).

Flags
-----

``tdet_flags`` has ERASE, SLIP and PRE of y(k−8), the word's own sample.
FREEZE is set when any of the eleven words k − 10 to k carried FREEZE,
because they all feed either the decision of step k − 8 or the two earlier
decisions in s. Each track counts its valid words since the last FREEZE,
saturating at 11, and FREEZE is sent while the count is below 11.

Fill, enable and invalid words
------------------------------

A track's ENABLE is read with its word in cycle t. While it is low, every
word of the track, valid or not, clears the track's path metrics, survivors,
delay line, history and both counters to zero, and no word of the track
leaves valid.

A word with ``eq_valid`` low leaves every state of its track alone and
yields an invalid tentative word. The flags of invalid words are not read,
because the interpolator carries them into its next valid word.

After ENABLE rises the track counts its valid words. Step k (counting from 0)
yields a valid tentative word only from k = 10 on, when the survivor has seen
eight steps and both history bits are decisions. The first valid word
therefore carries y(2). The earlier steps still run the trellis and shift
their decisions into the history.

Example
-------

With the reset target (T0 = 32, T1 = T2 = 0), y_k = 30 and all path metrics
equal, branches with a_k = +1 have e = −2 and BM = 4, and branches with
a_k = −1 have e = 62 and BM = 3844. States 2 and 3 (a_k = +1) gain 4 and
states 0 and 1 gain 3844, and every tie of a state's two candidates goes to
p0.
