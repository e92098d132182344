Statistics engine
=================

The statistics engine ``rft_stat`` learns, for every track of its lane, the
detector's target and the noise statistics of 16 bit contexts, and turns them
into the parameters of the detector's branch metrics. It watches the framing
unit's decisions together with their samples, updates a small set of running
moments per context, and a shared solver writes the solved predictor, bias,
variance terms and branch constants into the detector's parameter store
(:doc:`sova`). The engine comes out of reset disabled, and while it is
disabled the detector behaves exactly as with register-loaded parameters.

The detector is the noise-predictive form of the correlation-sensitive
detector of *Correlation-Sensitive Adaptive Sequence Detection*. We track the
statistics with the recursive update of its Section III, with the
time-dependent forgetting factor that section suggests for the start-up, and
we keep them per bit context and learn them from a known training sequence as
*Channel modeling and detector design for dynamic mode high density probe
storage* does per state transition (Section III-D).

Ports
-----

==================================== ==== ============================================================
Port                                 Dir  Meaning
==================================== ==== ============================================================
``frm_valid``, ``frm_track``         in   Decision word of a track (``frm_dec_valid`` of framing)
``frm_bit``                          in   Detected bit, 1 stands for +1
``frm_y``                            in   Sample y of the decision, equalizer units
``frm_flags``                        in   Flags of y, only FREEZE is used
``frm_train``                        in   The decision lies in a training burst found from a sync mark
``frm_train_bit``                    in   Known training bit of the decision
``frm_hold``                         in   Training window at a flywheeled position
``eq_track``                         in   Slot at the detector input
``lregs_trk_ctrl``                   in   TRK_CTRL images (ENABLE, ADAPT_HOLD)
``lregs_det_target``                 in   DET_TARGET images
``lregs_stat_cfg``                   in   STAT_CFG images
``lregs_ctx_reset``                  in   Context reset pulse per track
``pstore_stat_*``                    in   Store read-back for refreshes
``stat_target``                      out  Target image per track
``stat_ps_*``                        out  Store write port
``stat_rd_ctx``                      out  Context of the store read-back
``stat_event``, ``stat_event_track`` out  EVT_SINGULAR and its slot
==================================== ==== ============================================================

The store write port carries ``stat_ps_we``, ``stat_ps_track``,
``stat_ps_ctx`` and the six values of one context (``stat_ps_p1``,
``stat_ps_p2``, ``stat_ps_add``, ``stat_ps_weight``, ``stat_ps_tb0``,
``stat_ps_tb1``) in the formats of the DET_STAGE registers. The read-back
port returns the same six values of context ``stat_rd_ctx`` of the track whose
slot is at the detector input.

The write port is decoded from the running job's own registers (its track,
its context and whether it is a refresh), never from the turn counter or from
a job that starts in the same cycle. Because a write only comes from a
running job, this gives the same writes, and it keeps the turn lookup off the
store's next entry and its register read-back, which settle in one cycle.

Configuration
-------------

STAT_CFG has two enables and three parameters per track. It resets to zero,
and a typical setting is K = 6, TGT_MU = 12 and MIN_COUNT = 8.

====== ============ ===== ===================================================
Bits   Field        Reset Meaning
====== ============ ===== ===================================================
0      CTX_EN       0     Context statistics run and the solver writes the
                          store
1      TGT_EN       0     Target adaptation runs
7:4    K            0     Forgetting exponent, 4 to 10. Smaller values are
                          taken as 4 and larger ones as 10
11:8   TGT_MU       0     Step of the target LMS is 2^−TGT_MU. Values below
                          the larger of 12 and K + 4 (K as taken) are taken
                          as that value
17:12  MIN_COUNT    0     Updates a context needs before it is solved
====== ============ ===== ===================================================

With both enables low the engine writes nothing and ``stat_target`` equals
DET_TARGET bit for bit. The parameter store resets to zero, so software
resets the track's contexts (TRK_CTRL.CTX_RESET) before it sets CTX_EN, which
gives every context that is not yet solved Euclidean-equivalent values. Their
additive term is ADD_E of :doc:`sova`, which is 16·ln(16σ_E²) for the variance
σ_E² that the Euclidean weight stands for, on the same scale as the ADD of a
solved context below. Register-loaded parameters (DET_STAGE and DET_COMMIT)
work in every setting. While CTX_EN is high a register commit stays in the
store until the engine next writes that context, which is its next solve or
a target refresh. A register commit is never lost to a refresh, because the
later of the two writes wins (see Target refresh).

Decision words
--------------

The engine takes the framing unit's decision words. A track makes at most
one decision per frame. For each valid word of an enabled track the engine
uses the bit

.. code-block:: text

   a_k = frm_train ? frm_train_bit : frm_bit

so a training burst replaces the detected bits with the known ones. The
framing unit raises ``frm_train`` only at positions counted from a found sync
mark. It raises ``frm_hold`` for training positions of a flywheeled track, and
such a decision adapts nothing, because a position that is one bit off would
teach every context the wrong bits.

Each track keeps a short history: the bits a_k−1 to a_k−3, the residuals
r_k−1 and r_k−2 and the FREEZE flags of y_k−1 and y_k−2. The history is
cleared while TRK_CTRL.ENABLE is low and advances on every valid word, adapted
or not. Bits are taken as a = +1 for 1 and −1 for 0.

Next to the history each track has a fill count of up to four words. It leaves
zero only on a training word, a valid word with ``frm_train`` high and
``frm_hold`` low, and from then on every valid word of the track advances it.
While it is zero, any other word leaves it at zero. The count is cleared while
ENABLE is low and by the track's context reset, and a clear wins over an
advance in the same cycle. We start the count only in a training burst because
the words in front of it (the lead-in, the preamble and the sync mark) carry
detected bits. Contexts solved from their statistics would bias the detector
before the burst and through the sync mark.

For a valid word the engine forms, with the track's committed target
(T0, T1, T2),

.. code-block:: text

   s_k = a_k*T0 + a_k-1*T1 + a_k-2*T2
   r_k = min(127, max(-127, y_k - s_k))
   c   = 8*[a_k=+1] + 4*[a_k-1=+1] + 2*[a_k-2=+1] + [a_k-3=+1]

The context c uses the detector's state numbering, so the statistics of
context c set the parameters of the detector's context c.

A word adapts (updates the target and its context) only when all of these
hold:

* the track's fill count is four, so after ENABLE rises or a context reset
  the fifth word of a training burst is the first that adapts, and every
  value above (r_k−2 uses a_k−4) comes from known training bits,
* none of y_k, y_k−1 and y_k−2 carries FREEZE,
* TRK_CTRL.ADAPT_HOLD and ``frm_hold`` are low.

A track whose training positions are all flywheeled never starts its count,
so it adapts nothing in that sector. The same holds for a track that joins
at a resync mark without having seen its training burst. Once the count is
full the track keeps adapting, on detected bits after the burst and through
later sectors, until ENABLE falls or a context reset clears the count.

Target adaptation
-----------------

The target is monic, g0 = 1, so T0 = A is always DET_TARGET.T0 and the engine
adapts T1 = A·g1 and T2 = A·g2 by LMS on the residual. Each track has two
accumulators A1 and A2, signed with 16 fractional bits, saturated to −128 to
127.99998. While TGT_EN is low they hold DET_TARGET.T1·2^16 and T2·2^16, the
committed target is DET_TARGET and the track's bit counter is zero. With
TGT_EN high an adapting word does

.. code-block:: text

   A1 = sat(A1 + a_k-1 * r_k * 2^(16 - TGT_MU))
   A2 = sat(A2 + a_k-2 * r_k * 2^(16 - TGT_MU))

The bit counter counts every valid word of the track modulo 256, whether the
track adapts yet or not. On the word that wraps it to zero, after that word's
own update, the engine rounds C_i = floor((A_i + 2^15) / 2^16), clipped to
−128 to 127, and if (C1, C2) differs from the committed pair it commits the
new pair. The next word of the track already uses it. Before the first
adapting word the accumulators still hold DET_TARGET, so such a wrap commits
nothing. ``stat_target`` of the track is then {0, C2, C1, T0} in the
DET_TARGET layout. A new target is therefore committed at most once every 256
bits of the track.

Because every adapting word of a commit interval sees the same committed
target, the interval moves A_i by about 256·2^−TGT_MU times the target's
error, and the commit leaves (1 − 2^(8 − TGT_MU)) of the error. From
TGT_MU = 12 to 15 a commit removes 1/16 down to 1/128 of the error per
interval.

The context means must follow the committed target. After a commit they
hold residuals against the old target for about 2^K updates of each context
(see Target refresh), which is about 2^(K+4) bits of the track, because a
context sees about one word in 16. A commit interval moves the target by
2^(8−TGT_MU) of its error, so the target settles over about 2^(TGT_MU−8)
intervals, or 2^TGT_MU bits. The engine therefore takes TGT_MU below K + 4
as K + 4, so that the target never moves faster than the means follow it,
and below 12 as 12, so that a commit carries at most 1/16 of one interval's
noisy estimate. From K = 4 to 8 the smallest step is 2^−12, and at K = 10
it is 2^−14.

A commit starts a refresh of the track's 16 contexts when CTX_EN is high,
which is described under the solver.

Context statistics
------------------

Each context keeps nine moments of the residual vector (r_k, r_k−1, r_k−2):
three means and six second moments.

======= ========================== ====== ======== ============================
Field   Sample                     Bits   Fraction Range of the sample
======= ========================== ====== ======== ============================
M0      r_k                        20     12       −127 to 127
M1      r_k−1                      20     12       −127 to 127
M2      r_k−2                      20     12       −127 to 127
S00     r_k·r_k                    25     10       0 to 16129
S01     r_k·r_k−1                  25     10       −16129 to 16129
S02     r_k·r_k−2                  25     10       −16129 to 16129
S11     r_k−1·r_k−1                25     10       0 to 16129
S12     r_k−1·r_k−2                25     10       −16129 to 16129
S22     r_k−2·r_k−2                25     10       0 to 16129
======= ========================== ====== ======== ============================

The 210 bits of a context, its update count n of 10 bits, which saturates
at 1023, and bitlen(n) in 4 bits sit in one word of the moments memory, 64 words of one
lane (``{track, c}``), behind ``rft_ram_1r1w``. Next to the memory each
context has a used flag in flops. A context whose flag is low reads as count
zero, which marks an empty context, whatever its word holds, so a context
reset only has to clear the 16 flags of its track.

An adapting word with CTX_EN high updates its context c. With n the count
before the update, every field x with F fractional bits and its integer
sample v becomes

.. code-block:: text

   j  = min(K, bitlen(n))                 (bitlen(0) = 0, bitlen(5) = 3)
   h  = 2^(j-1) if j > 0, else 0
   x' = x + floor((v*2^F - x + h) / 2^j)

and n becomes min(n + 1, 1023). The first update has j = 0 and loads the
sample exactly, whatever the word held before. The next ones weigh the sample
by 1/2, 1/4, 1/4, 1/8 and so on, which is close to a running average, until
2^−K takes over as the forgetting factor 1 − 2^−K. A new field value always
lies between the old value and the sample, so no field overflows.

The fields carry at least K_max = 10 fractional bits because an update adds
only floor((v·2^F − x + h)/2^j). With fewer bits the rounding would stop a
field up to 2^(j−1) LSBs short of a steady sample, and with 4 fractional bits
at K = 10 that is 32 units of a second moment, far more than a typical noise
variance.

As an example, take K = 10 and a context whose first four residual samples
r_k are 4, −2, 6 and 3. M0 goes through 16384, 4096 (16384 + floor((−8192 −
16384 + 1)/2)), 9216 and 9984 (9216 + floor((12288 − 9216 + 2)/4)), that is
4.0, 1.0, 2.25 and 2.44, where the exact running means are 4.0, 1.0, 2.67 and
2.75.

Pipeline and memory timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

For a word at the engine input in cycle t the update runs in six stages.

===== ===============================================================
Cycle Work
===== ===============================================================
t     Bits, context, s_k. The track's history and fill count advance
t+1   r_k. The track's residual history advances. Target accumulators
      are updated from t+2 and a target commit shows from t+4
t+2   Six products and the pre-scaled samples, memory and used flag read
t+3   Count from the memory word, j, differences v·2^F − x + h
t+4   Differences shifted by j, sums x'
t+5   Memory write, used flag set, pending register write
===== ===============================================================

The products are formed before the memory data arrives, so the
read-modify-write of a context ends in cycle t+5. The same track's next word
enters in cycle t+4 at the earliest and reads in cycle t+6, so it sees the
updated moments and count even when it hits the same context. The memory
and the flags are used in a cycle fixed by the slot of the word, so a
track's traffic cannot delay another track's update.

Solver
------

The lane has one solver, built around one 16 × 16 multiplier. It turns a
context's moments into its predictor taps, bias, variance terms and branch
constants, one job at a time.

Turns and pending registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every update whose new count is at least MIN_COUNT copies the context index
and its new moments into the track's pending register, which therefore always
holds the track's newest solvable context. The register keeps each field
floored to 1/256 (16 bits for a mean, 23 bits for a second moment), which is
all the solver takes.

The solver serves the four slots in turns of 7 frames. A frame counter and a
two-bit turn counter start at zero after reset. The frame counter advances
in every cycle in which ``eq_track`` is 3 and wraps from 6 to 0, and the turn
counter advances when it wraps. In the cycle in which the frame counter is
zero and ``eq_track`` equals the turn counter, the solver starts the turn's
job for that track, when the track has CTX_EN high and no context reset in
that cycle:

#. a refresh of up to two contexts, while a target refresh is running,
#. otherwise a solve of the pending context, whose pending register is then
   emptied,
#. otherwise nothing, and the turn goes unused.

Turns start 29, 29, 29 and 25 cycles apart, so each track has a turn every
112 cycles (28 frames), in its own slot, whatever its lane-mates do. We call
the cycle of the start phase 0 of the job. Every store access of a job falls
in a phase that is a multiple of 4, which is the track's slot, and the last
one is phase 24, so a job always ends before the next turn starts.

A solve copies the three means in phase 0 and reads the second moments from
the pending register itself until phase 7. The track's pending register is
therefore locked in phases 0 to 7 of a solve: an update of the track whose
pending write (cycle t + 5 of its word) falls in those phases leaves the
register as it is, so it stays empty after the solve until a later update
writes it. A solvable context that loses its pending write this way is
offered again by its next update.

============================== ==================================================
Quantity                       Value
============================== ==================================================
Job starts of one track        Every 112 cycles, at fixed points after reset
Solve, start to store write    24 cycles (phase 24)
Pending context to job start   At most 112 cycles while no refresh runs
Refresh of 16 contexts         Eight turns, done within 920 cycles of the commit
============================== ==================================================

A solve takes the pending moments and the track's committed target in phase
0 and writes all six values of the context in phase 24, which the store
applies for the step at the detector input in that cycle. A singular solve
writes nothing and raises EVT_SINGULAR in phase 24 instead.

Solve arithmetic
~~~~~~~~~~~~~~~~

All values are integers. ``rnd(z, s)`` is floor((z + 2^(s−1)) / 2^s), and
``clip(z, lo, hi)`` limits z to lo to hi. From the pending moments (M and S
in 1/256) a solve computes:

.. code-block:: text

   C_ij = 16*S_ij - rnd(M_i*M_j, 4)                covariance in 1/4096
   C_ii = max(C_ii, 0)
   a_i  = floor((bitlen(C_ii) - 14) / 2)           -7 to 6, one per residual
   c_ij = clip(rnd(C_ij, a_i + a_j), -32767, 32767) (C_ij << -(a_i + a_j) when
                                                   a_i + a_j <= 0)
   D    = c11*c22 - c12*c12
   singular when D <= (c11*c22) >> 6
   N1   = c22*c01 - c12*c02
   N2   = c11*c02 - c12*c01
   e    = bitlen(D)                                21 to 30 when not singular
   R0   = RECIP[D >> (e - 8)]                      128 to 255
   T    = ((D >> (e - 15)) * R0) >> 8
   R    = (R0 * (2^15 - T)) >> 7                   16385 to 32767
   s_i  = least of 0 to 4 with N_i >> (e - 14 + s_i) in -32767 to 32767
   singular when N1 or N2 fits at none of them
   N'_i = N_i >> (e - 14 + s_i)
   δ_i  = a_0 - a_i
   P_i  = rnd(N'_i*R, 22 - δ_i - s_i)              taps, p_i = P_i/64
   singular when P1 or P2 lies outside -128 to 127
   H_i  = rnd(N'_i*R, 16)                          scaled taps in 2^(s_i - 12)
   v    = c00 - rnd((H1*c01 << s1) + (H2*c02 << s2), 12)
   V    = max(1, v << (2*a_0 - 4))                 variance in 1/256
                                                   (v >> (4 - 2*a_0) when a_0 < 2)

with the reciprocal table, indexed by the seven bits of d = D >> (e − 8)
below its leading one,

.. code-block:: text

   RECIP[d] = round(2^15 / (d + 0.5))

Each residual gets its own power-of-two scale 2^a_i, which puts every
diagonal term c_ii in 2^13 to 2^15 (an empty variance stays zero), so the
2 × 2 system works on 16-bit operands whatever the size of each variance. It
solves for the taps of the scaled residuals, p_i·2^−δ_i, and the rounding
shift 22 − δ_i − s_i (5 to 35) turns them back into the taps of the residuals
themselves. The hardware shifts first and rounds after, as
rnd(x, s) = floor((floor(x/2^(s−1)) + 1)/2), which gives the same value, and it
limits s − 1 to 31, which changes nothing because \|N'_i·R\| < 2^30. A system
is singular when the correlation of r_k−1 and r_k−2 in the context reaches
about 0.992 (D·64 ≤ c11·c22), which also covers an empty variance, when a
scaled numerator does not fit 16 bits at any s_i, or when a tap does not fit
its 8 bits. A singular job writes nothing, so the context keeps its old
parameters, and raises EVT_SINGULAR for the track in the cycle in which it
would have written. Because c11 and c22 are at least 2^13 in a system that is
not singular, D exceeds 2^20 there, so e is at least 21 and every shift by
e − 8, e − 14 and e − 15 is a right shift.

The reciprocal takes one Newton-Raphson step from the table. With
d = D·2^−e in 1/2 to 1, the table gives R0 ≈ 2^7/d to about 2^−8, T is
d·R0·2^7, which is 2^14 to that error, and R0·(2^15 − T) squares the error
away. R stands for 2^14/d and lies within 2^−13 of it for every D, which
``solve_sweep.py`` (below) confirms over all 2^14 values of D >> (e − 15),
each with the lowest and the highest remainder below it. The step uses the
solver's multiplier twice, for (D >> (e − 15))·R0 and R0·T, and the subtraction
R0·2^15 − R0·T follows the second product.

The variance uses the scaled taps H_i, not the rounded P_i, because
c00 − p·b is exact only at the optimal taps and the rounding of P to 1/64
would show in it to first order. N'_i and R each have 16 bits, so
\|H_i\| ≤ 16384 and H_i fits the multiplier as it is. In hardware the first
product of v starts from 4096·c00 + 2047, which folds the rounding into the
two subtractions.

The variance terms come from V = 2^E·f with 1 ≤ f < 2 and the five bits w of
V below its leading one (zeros fill in below bit 0):

.. code-block:: text

   ADD    = min(255, floor((LNE[E-4] + LNF[w] + 4) / 8)), 0 when E < 4
   LNE[x] = round(128 * ln(2) * x)
   LNF[w] = round(128 * ln(1 + (w + 0.5)/32))
   M      = min(15, round(16 / (1 + (w + 0.5)/32)))
   S      = min(15, E - 8), with M = 15 and S = 0 when E < 8

ADD stands for 16·ln(V/16) = 16·ln σ² + 16·ln 16, which is 0 to about 200
for σ² from 1/16 to the largest variance, so the offset keeps it non-negative
without a per-track minimum. The weight M·2^−S stands for 16/σ² = 4096/V,
and M lies in 8 to 15. A context with σ² below one unit gets the largest
weight, 15.

The numerator exponent s_i is there for contexts with strongly predictable
noise. N'_i at s_i = 0 is the tap of the scaled residuals, p_i·2^−δ_i, times
D·2^(14−e), which lies in 2^13 to 2^14, so it fits 16 bits only while that
tap stays below 2 to 4. A tap that fits its own 8 bits can pass this when its
residual has the larger scale. For example, a tap of 1.16 with δ1 = −1 is 2.32
on the scaled residuals, and with D just below 2^e, N1 >> (e − 14) is about
38,000. The solve then takes s1 = 1, N'1 is about 19,000 and
P1 = rnd(N'1·R, 22) = 74, the nearest tap. Four steps always suffice for a
system whose c_ij form a positive semi-definite matrix: its smallest
eigenvalue exceeds D/(c11 + c22) > 64, so a scaled tap stays below
(2^15/64)^0.5 < 23 and N_i >> (e − 14) below 23·2^14 < 32767·2^4. The
singular rule for a numerator that fits at no s_i is a guard for matrices
that the rounding of c_ij has made indefinite, and such a system has taps
far outside −2 to 2. A larger s_i makes H_i coarser, 2^(s_i − 12) instead of
2^−12.

Two errors remain in the variance when the taps predict most of the
residual, because σ² is then a small difference of two terms about g times
larger, with g = C00/σ² the prediction gain. The reciprocal adds at most
g·2^−13 to the relative error of σ², less than one unit of ADD up to
g = 500. The larger part is the rounding of c_ij to 16 bits, 2^−14 to 2^−16
of the diagonal, which the taps multiply, and it grows to about g/40 units of
ADD in the worst contexts. ``python3 dv/units/stat/solve_sweep.py`` runs the
integer solve above against a float solve of the same pending moments for
random contexts (residual scales 0.3 to 60, taps to ±2, gains to 2,000),
leaving out the borders and small variances that the tests below leave out.
In 200,000 contexts it found ADD within 1 unit of 16·ln(16σ²) below g = 32
and within 1 + g/16 everywhere, and the weight within 1/8 + g/256 of 16/σ²
everywhere.

A covariance is the difference of a second moment and a product of means,
and with both floored to 1/256 it is only good to about (\|m_i\| + \|m_j\| + 1)/256.
A context whose residuals sit far from zero with little spread, such as one
pinned near the residual clip (m ≈ 127, σ² below about 1), therefore has
covariances that are mostly rounding, and its taps and singular decision can
differ from a solve of exact moments. The rounding of M_i·M_j to 1/4096 in
C_ij also separates the integer solve from a float solve of the same floored
moments when a residual's spread is small against its mean. With a spread
below about 0.5 and means near 20, the taps can differ by a little more than
the tests' tolerance of 2/64. No simulation test has flagged such a
context, and the model's own test (``dv/model/test_stat.py``) keeps every
spread at 0.5 or more.

The branch constants use the track's committed target in phase 0 of the
job, m_i = rnd(M_i, 2) (means in 1/64) and u = a_k−2·T0 + a_k−3·T1 with the
bits of c. A target commit during the job starts a refresh, which begins in
the track's next turn, reads this job's write and moves it by the change.

.. code-block:: text

   x1 = 64*s_k-1 + m1
   x2 = 64*u + m2
   x3 = 64*T2
   B  = 64*(64*s_k + m0)
   Z  = B - P1*x1 - P2*x2
   TB0 = clip(rnd(Z + P2*x3, 12), -512, 511)       branch 2c, a_k-4 = -1
   TB1 = clip(rnd(Z - P2*x3, 12), -512, 511)       branch 2c+1, a_k-4 = +1

This is T_b = s_k − p1·s_k−1 − p2·s_k−2 + μ with μ = m0 − p1·m1 − p2·m2, the
formula of :doc:`sova`, evaluated with the rounded taps.

As an example, a context whose residuals are white with variance 25 and zero
mean has C00 = C11 = C22 = 102400, C01 = C02 = C12 = 0, so every a_i = 1, c00 = 25600,
P1 = P2 = 0 and V = 6400. Then E = 12, w = 18, ADD = floor((710 + 58 + 4)/8)
= 96 (16·ln 25 + 16·ln 16 = 95.9), M = round(16/1.578) = 10 and S = 4, a
weight of 0.625 for 16/25 = 0.64.

Target refresh
~~~~~~~~~~~~~~

A target commit of a track with CTX_EN high sets the track's refresh count to
16. While the count is not zero, the track's turns are refresh turns and
refresh contexts 0 to 15 in order, two per turn. The first context of a turn
is read in phase 4 and written in phase 12, the second is read in phase 16
and written in phase 24, and the count drops by one at each read. In its read
phase the refresh reads the context's P1 and P2 from the store, and with ΔT1
and ΔT2 the change of the commit it forms

.. code-block:: text

   x1 = 64*(a_k-2*ΔT1 + a_k-3*ΔT2)
   x2 = 64*a_k-3*ΔT1
   x3 = 64*ΔT2
   B  = 4096*(a_k-1*ΔT1 + a_k-2*ΔT2)
   δ0 = rnd(B - P1*x1 - P2*x2 + P2*x3, 12)
   δ1 = rnd(B - P1*x1 - P2*x2 - P2*x3, 12)

In its write phase it reads all six values again, and when P1 and P2 are
still those of the read phase it writes

.. code-block:: text

   TB0' = clip(TB0 + δ0, -512, 511)
   TB1' = clip(TB1 + δ1, -512, 511)

with P1, P2, ADD and WEIGHT written back as read in that phase. This moves
each T_b by exactly the change of s_k − p1·s_k−1 − p2·s_k−2, so a context
that was never solved ends with the Euclidean constants of the new target.
The refresh rounds once per commit, and the next solve of the context
recomputes T_b from its statistics. Target commits are at least 256 bits
(1,024 cycles) apart and a refresh ends within 920 cycles, so a refresh
always ends before the next commit.

A register commit (DET_COMMIT) is applied in the track's slot, so it can
reach the store between the two reads of a refresh of the same context in
the read phase itself, where the read sees the values from before the
commit, or four cycles later. The later write wins either way, and no commit
is lost:

* A commit that keeps P1 and P2 is moved by the refresh like any other
  value, because the refresh adds δ to the T_b that the store holds in its
  write phase. The result is that of the commit followed by the refresh.
* A commit that changes P1 or P2 makes the refresh write the six values back
  as the store holds them, so the committed values stay, as if the commit
  had come after the refresh. The refresh count still moves on, and that
  context is not refreshed again.
* A commit that reaches the store in the write phase waits for the next
  frame (:doc:`sova`), so it lands after the refresh and stays.

As an example, take ΔT1 = 2, ΔT2 = 0 and context 12 (a_k−1 = +1, a_k−2 =
a_k−3 = −1) holding P1 = 26, P2 = −8 and TB0 = 43. The refresh reads the
taps in phase 4 and gets x1 = −128, x2 = −128, x3 = 0 and B = 8192, so δ0 =
rnd(8192 + 3328 − 1024, 12) = 3. A commit applied in phase 4 or 8 that
loads TB0 = 40 with the same taps ends as TB0 = 43 after phase 12. A commit
that loads P1 = 20 ends as exactly the committed values.

The moments of a context are residuals against the target in force at each
update. After a commit they still hold residuals against the old target for
a while, so T_b of a solve carries part of the change until the context's
means have followed it, over about 2^K updates of the context.

Multiplier and job steps
~~~~~~~~~~~~~~~~~~~~~~~~

Every product of the job goes through the one 16 × 16 signed multiplier,
whose operands are picked from the job's registers and whose product is
registered. A solve issues 21 products, one per cycle where their operands
are ready. A step that consumes a product adds at most a rounding or a
subtraction to it, and each normalization (bit length, shift and clip) has a
cycle of its own.

===== ============================================ ==============================
Phase Multiplier operands                          Result formed from the product
===== ============================================ ==============================
0     (means and target taken)                     Target sums, then x1, x2, x3
                                                   and B with the means in phase 1
1–6   M0·M0, M1·M1, M2·M2, M0·M1, M0·M2, M1·M2     C_ij in the next phase, c_ij
                                                   and a_i one phase later
7–12  c11·c22, c22·c01, c12·c12, c12·c02,          D and the singular test in 10,
      c11·c02, c12·c01                             e and N1 in 11, R0, D >> (e − 15)
                                                   and N'1 in 12, N2 in 13
13,14 (D >> (e − 15))·R0, R0·T                     T in 14, R in 15
16,17 N'1·R, N'2·R                                 N'2 in 16, P_i and H_i in 17
                                                   and 18
18,19 H1·c01, H2·c02                               v in 19 and 20, V, then ADD
                                                   and the weight in 21 to 23
20–22 P2·x3, P1·x1, P2·x2                          Z, then TB0 and TB1 in 23
24    (none)                                       Store write or EVT_SINGULAR
===== ============================================ ==============================

The shifts that the taps (phases 17 and 18) and the variance (phases 19 and
20) apply to the product are registered a phase ahead, the variance's as a
one-hot code, so no phase bit and no shift decode stands in front of those
adders. The engine, solver included, is 14,574 cells per lane in ``make
synth-lane``, against its budget line of 15,000, and its worst path (from the
solver's turn counter through the pending-register select into Z of the job)
has 170.5 ps of slack at 3.0 ns with an ideal clock. In the full build of
``make synth`` none of its paths is among the 200 worst of the report, which
have at most 208.4 ps.

A refresh turn forms x1, x2, x3 and B in its read phase r and the next one,
uses the multiplier for P2·x3, P1·x1 and P2·x2 in phases r + 1 to r + 3
(5 to 7 and 17 to 19), and forms δ0 and δ1 in phase r + 4. The operand
selects of the multiplier are registered from the next phase, so only a flop
stands in front of it. The job registers hold one job, so a job never overlaps another. A
checker asserts that every job of a track starts exactly 112 cycles after
the track's previous turn and writes only in phase 4j of its own slot.

Context reset
-------------

A CTX_RESET pulse of a track clears the used flags of its 16 contexts in the
pulse's cycle, which empties them. It also empties the track's pending
register, stops a running refresh and drops the track's updates in flight and
its solver job, which then writes nothing from the pulse's cycle on. The other
tracks run on. The pulse clears the track's fill count as well, so the track
learns again only from its next training burst. A word in the pulse's cycle
still finds the count as it was, and when the count was full it steps the
target, although its context update is dropped. The store loads the
Euclidean-equivalent parameters within one frame (:doc:`sova`), with ADD =
ADD_E of the track's DET_CFG, so the track's contexts keep them until each is
solved again after MIN_COUNT new updates. For the usual weight of 1/4 an
unsolved context carries ADD = 111, and a solved context of the same variance
(σ² = 64) gets 111 from the solver as well. The store's target input is
``stat_target``, so with TGT_EN high the branch constants of the load use the
committed target, not the DET_TARGET register. The target is not reset.

Freeze and hold
---------------

Any FREEZE flag in the three-sample vector stops the word's target and
context update, as do ADAPT_HOLD and ``frm_hold``. The word still advances
the track's history, its fill count once started and its bit counter, so the
window of a frozen sample ends by itself two words later.

Isolation
---------

The engine's only resources shared between tracks are the moments memory and
the solver. Each is used in cycles fixed by the slot and the turn counter,
never by another track's traffic, so a track's statistics, its solve points
and its store writes are the same whatever its lane-mates carry. The only
way one track affects another is a context reset, which touches only its
own track.

Floating-point model
--------------------

A floating-point model of the same detector keeps, per track and context, the
nine moments as real numbers with exactly the update rule above (the same j
from the same count, the same K, the same adapting words), the same target
LMS and commit points, and solves a context at the same points, which are
the turns and phases of the solver above. For a solve
it computes the covariances, p = C⁻¹b, σ² = C00 − p·b, μ and T_b in real
arithmetic, ADD = 16·ln(16σ²) and weight 16/σ². It treats a context as
singular where the correlation of r_k−1 and r_k−2 reaches 0.992, where a tap
lies outside −2 to 127/64, and where the integer steps of the solve up to N'_i
find a numerator that fits at no exponent s_i.

Verification
------------

The testbench ``tb_stat`` drives ``rft_stat`` alone with decision words, the
slot of the detector input and register images, and it records every memory
write with its count, every solver start, every store write, every target
commit and every event. ``stat_post.py`` compares them with
``dv/units/stat/stat_model.py``, a separate Python implementation of this
chapter: the moments and counts bit for bit, the target commits bit for bit,
and each store write against a floating-point solve of the model's own
moments of that context as the pending register holds them, and also bit for
bit against the model's integer solve of this chapter on the same moments.
The unit model takes only the limits of K and TGT_MU from the reference
model (``rftmodel.stat``), so that the two cannot drift apart on them.
A twin of the engine and store in the same
testbench gets only track 0's words, and in every test each cycle's track-0
store write, target and event must be the same in both, so that no traffic
or context reset of the other tracks can reach track 0.

============================ =====================================================
Test                         Stimulus and check
============================ =====================================================
``stat_empty_start``         K = 10, four tracks from empty contexts through a
                             training burst, the first updates of every context
                             against the model's running mean and variance
``stat_forget_k4``           K = 4, long decision-directed run after a burst of
                             32 words, moments and solves
``stat_forget_k10``          K = 10, long run, moments and solves, track 3 disabled
``stat_singular``            Residuals of r_k−1 and r_k−2 that are equal in some
                             contexts: no write and EVT_SINGULAR for those
``stat_solve``               Correlated coloured noise, every solve against a
                             floating-point solve within the stated tolerance
``stat_target``              Target adaptation with commits and refreshes
``stat_target_low_mu``       Target adaptation at K = 6 and TGT_MU = 0, 8, 10
                             and 11 on the four tracks, all taken as 12, from a
                             target 8 away in T1. Besides the model, each
                             track's last commit must lie within 1.5 of the
                             channel's (16, 3.2)
``stat_target_low_mu_k8``    Target adaptation at K = 8 and TGT_MU = 0, 8, 11
                             and 13, which the engine takes as 12, 12, 12 and
                             13, with at least 4 commits on every track
``stat_target_low_mu_k10``   Target adaptation at K = 10 and TGT_MU = 10, 12,
                             13 and 15, taken as 14, 14, 14 and 15, with at
                             least 3 commits on every track
``stat_ctx_reset``           Context reset of one track under traffic, each
                             followed by a new burst, the other tracks compared
                             with the model without the reset
``stat_off``                 Both enables low: no store write and ``stat_target``
                             equal to DET_TARGET
``stat_forget_k4_tpl2``      ``stat_forget_k4`` in a lane of two tracks
``stat_commit_race``         Target refreshes with register commits landing on
                             the refreshed context before, between and at the
                             two reads, with and without a change of the taps
``stat_clip``                Noise of an AR(2) process (taps 1.8 and −0.9) with
                             a larger scale after a transition, so that some
                             scaled numerators need an exponent s_i above 0 for
                             taps that fit, and those solves must write the
                             float taps. Prediction gains reach 120
``stat_clip_mild``           The same with AR taps 1.4 and −0.6, at prediction
                             gains below about 20
``stat_pretrain``            Lead-in silence, a preamble tone or random words in
                             front of each track's first burst at MIN_COUNT 4
                             with both enables on, context resets in data with
                             and without a later burst (also in the cycle of a
                             data word and of a training word), a burst of two
                             words, and a track whose training words are all
                             held, which must never adapt
============================ =====================================================

Every scenario starts each track with a training burst, because a track
adapts nothing before it. Besides the comparison with the model, the POST step
checks that no memory write, solve start or target commit comes from a span
of a track that may not adapt. Such a span runs from the start or a context
reset to the fifth word from the model's next arming word. A commit at the
first wrap after a reset may still carry the target steps of the words before
it.

A store write passes when P1 and P2 are within 2 of 64·p of the float solve,
TB0 and TB1 within 2 of the float T_b, ADD within 1 + g/16 of 16·ln(16σ²)
and M·2^−S within a relative 1/8 + g/256 of 16/σ², with g = C00/σ² the
prediction gain. Below σ² = 1/4 ADD need only stay below its value there plus
2. Where the float solve lies within 0.97 to 0.995 of correlation or within 3
of a tap limit, the singular decision may go either way. The numerator
guard has no such border, because the model decides it with the integer
steps of the solve up to N'_i. A refresh must
match exactly the change of the values that the store held when the job read
them, and the pending moments of every solve must equal the model's.

The checker ``rft_chk_stat`` asserts in every test that store writes fall
in the written track's slot, that a store write comes only from a running
job of the solver, that each track's turns come exactly 112 cycles
apart and a pending solve starts at the track's next turn when no refresh
runs, that a solve writes or raises EVT_SINGULAR exactly 24 cycles after its
start unless a context reset drops it, that a context reset clears the used
flags of its track in the next cycle, and that ``stat_target`` equals
DET_TARGET while TGT_EN is low. It also asserts that the target step in use
is never above 2^−12 nor above 2^−(K+4). The checker keeps its own fill count
of each track from the decision words, ENABLE and the context resets by the
rule under Decision words, and asserts that a context write (cycle t + 5 of
its word) and a change of the track's target accumulators (seen in cycle
t + 3) come only from a word that found that count at four.

The proof job ``stat_solve`` (make formal) has two tasks. The turn task
takes the solver's turn counter alone, with ``eq_track`` advancing by one
every cycle from any start, and proves that each slot's turn comes only in
that slot's cycle, first within 16·F + 4 cycles of reset and then exactly
every 16·F cycles, with F frames per turn. It runs at F = 2, the smallest
size at which turns of different tracks differ in length, as a bounded proof
of depth 72 from reset, which covers the first turn of every slot and a full
round after it. The same properties are concurrent assertions in
``rft_chk_stat`` at F = 7, where they run in every engine test. The write
task takes the whole solver with every input free and proves by induction
that ``stat_ps_we`` is high only while a job is active and no context reset
has dropped it. The checker states the same rule from its own count of the
job's phases. The solve bound itself (phase 24 after the start) is asserted
in simulation only.
