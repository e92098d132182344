Detector
========

The detector ``rft_sova`` turns the equalized samples of a lane's tracks into
hard decisions with 4-bit reliabilities. Its front half computes 32 branch
metrics per step from a per-track parameter store and runs a 16-state
add-compare-select (ACS) recursion with modulo path metrics. Its back half
keeps the survivors, traces back with reliabilities and retimes the output,
and is described in :doc:`sova_traceback`.

Overview
--------

The trellis has 16 states and 32 branches. State s holds the last four bits
as ``s = {a_k, a_k-1, a_k-2, a_k-3}`` with a_k in bit 3, and a bit of 1 stands
for +1 and a bit of 0 for −1. The predecessor of s with decision d is
``{s[2:0], d}``, so d is the oldest bit a_k−4. Branch ``b = 2s + d`` carries
the five bits ``{a_k, ..., a_k-4}`` with a_k in bit 4, and its context is
``c = s``. The two branches into state s are 2s and 2s+1, and both belong to
context s.

A lane makes at most one detector step per cycle, and a track steps at most
once per frame. A step enters at the detector input (``eq_valid``,
``eq_track``, ``eq_y``, ``eq_flags``) and passes through three units.

=================== ======== =====================================================
Unit                Instance Job
=================== ======== =====================================================
``rft_sova_bmu``    u_bmu    Sample history, 16 filtered samples, 32 branch metrics
``rft_sova_pstore`` u_pstore Per-track parameter store, stage registers, register bus
``rft_sova_acs``    u_acs    Path-metric ring, 16 ACS units, Δ, best state
``rft_sova_back``   u_back   Survivors, traceback, reliabilities, output retiming
=================== ======== =====================================================

Every stage is slot-locked. For a word at the detector input in cycle t, the
branch metrics appear on the ``bmu_*`` word in cycle t + 5 and the finished
step on the ``acs_*`` word in cycle t + 8. Per-track state (the sample history,
the parameter store and the path metrics) sits in rings of four registers that
advance every cycle, so a step meets its own track's state without any
track-indexed multiplexer.

The detector input is 13 cycles behind the front end's output (gain 1,
timing recovery 8, equalizer 4), so it carries slot 3 in the first cycle
after reset. Every stage resets its slot field to the slot it holds in that
cycle, which is 2 for s0 of the branch metrics, 2 for the ``bmu_*`` word and
3 for the ``acs_*`` word, so the slots advance by one from the first cycle
after reset on.

A word whose track has ENABLE low is dropped at the input. The fields of
TRK_CTRL (ENABLE, EUCLID), DET_CFG and DET_TARGET that a step uses are all
sampled in the cycle in which its word is at the detector input, so a
register write never splits a step.

Restart
~~~~~~~

A track restarts when ENABLE is low in any of the four cycles that end with
its slot at the detector input, that is in cycles t − 3 to t for the input
slot in cycle t. At a restart the track's sample history is cleared (y_k−1 =
y_k−2 = 0) and its 16 path metrics are set to zero before the step of that
slot, if there is one, is taken. All states therefore start equally likely,
and the first step after a restart computes its metrics with zero history.
The restart bit travels with the word to the ``acs_*`` word
(``acs_restart``), where the back half restarts the track's step count. After
reset every track restarts at its first slot, because ENABLE is low in reset.

Branch metrics
--------------

The branch metric is the noise-predictive FIR form of the correlation-sensitive
metric of *Correlation-Sensitive Adaptive Sequence Detection*, Section II-B.
For each context c a two-tap predictor whitens the sample, and the metric is
the variance-dependent metric of that section, ln σ_c² + e_b²/σ_c², applied to
the prediction error. We scale it by K = 16 metric units and add a constant per
track so that it is never negative. In these units the metric is 2K = 32 units
per nat of log-likelihood.

All arithmetic is on integers, and all values below are two's complement
unless the table says unsigned.

=========== ======= ===================== ========================================
Value       Bits    Range                 Meaning
=========== ======= ===================== ========================================
y_k         8       −128 to 127           Equalized sample, equalizer units
P1_c, P2_c  8       −128 to 127           Predictor taps, p = P/64
Y_c         11      −640 to 635           Filtered sample of context c
T_b         10      −512 to 511           Expected filtered sample of branch b
e_b         8       −127 to 127           Saturated prediction error
M_c, S_c    4 + 4   0 to 15 each          Weight m·2^−S, unsigned
ADD_c       8       0 to 255              Additive term, unsigned metric units
BM_b        12      0 to 4095             Branch metric, unsigned
=========== ======= ===================== ========================================

BM_W is 12 and BM_MAX is 4095. A step computes, for every context c and
branch b = 2c + d:

.. code-block:: text

   Y_c  = floor((64*y_k - P1_c*y_k-1 - P2_c*y_k-2 + 32) / 64)
   e_b  = min(127, max(-127, Y_c - T_b))
   q_b  = floor(M_c * e_b*e_b / 2^S_c)
   BM_b = min(4095, ADD_c + q_b)

The first line rounds half up. The sum in it needs 17 bits and its quotient
always fits in 11 bits, so nothing saturates before e_b. The division by 2^S_c
is a right shift of the 18-bit product and truncates. The values y_k−1 and
y_k−2 are the track's two previous valid samples since its last restart, and
zero where there are none.

Euclidean mode
~~~~~~~~~~~~~~

When TRK_CTRL.EUCLID is set, the step ignores the store and uses P1 = P2 = 0,
ADD = 0, M = DET_CFG.EUCLID_WMANT and S = DET_CFG.EUCLID_WSHIFT, so Y_c = y_k.
The branch constant is the ideal sample of the branch's three newest bits:

.. code-block:: text

   T_b = a_k*T0 + a_k-1*T1 + a_k-2*T2

where a_k, a_k−1 and a_k−2 are bits 4, 3 and 2 of b taken as ±1, and T0, T1
and T2 are the signed fields of DET_TARGET. Every T_b lies in −384 to 384. For
a target amplitude near 32 we use a weight of 1/4 (EUCLID_WMANT = 8,
EUCLID_WSHIFT = 5), which keeps 127²·M/2^S below BM_MAX so that no Euclidean
metric saturates.

Pipeline
~~~~~~~~

The unit has five registers per word, s0 to s4. The logic in front of s1
forms two 8 × 8 products and their sum, and the one in front of s2 clamps
e_b to ±127. In front of s3 the signed e_b is squared, multiplied by M,
shifted by S and saturated to BM_MAX, and in front of s4 ADD is added with a
second saturation. The result equals the formula above, because saturating
q_b before the add changes no sum that stays below BM_MAX. The product M·e_b²
stays below 2^18, so q_b can only saturate for S of 5 or less, and the
saturation is found by comparing the product with 2^(12+S) rather than from
the bits shifted out. The weight and the additive term are each selected
between the store and the Euclidean values in the stage that uses them.

Of the eight Euclidean constants only the four with a_k = +1 are summed and
registered. The constant of the complementary pattern (all three bits
inverted) is exactly the negative, so the other four are their negations.

===== ===================================================== ==========
Stage Contents                                              Data bits
===== ===================================================== ==========
s0    Input word, y_k−1 and y_k−2, sampled register fields  8 + 16 + 37
s1    Y_c of 16 contexts, 4 Euclidean constants             16 × 11 + 4 × 10
s2    e_b of 32 branches, clamped to ±127                   32 × 8
s3    min(BM_MAX, q_b) of 32 branches                       32 × 12
s4    BM_b of 32 branches, the ``bmu_*`` word               32 × 12
===== ===================================================== ==========

The output word is ``bmu_valid``, ``bmu_track`` and ``bmu_metric``, which
holds branch b in bits ``[12b+11:12b]``. It also carries the step's y, flags,
restart bit and DELTA_SHIFT to the ACS ring.

Parameter store
---------------

Each track has 16 contexts of P1, P2, ADD and WEIGHT and 32 branch constants
T_b, 832 bits in flops. The store is a ring of four entries that advances
every cycle, and a track's entry passes the write point once per frame, in the
cycle in which the track's slot is at the detector input. The BMU reads the
predictor taps of the entry in stage s0, the branch constants in s1, WEIGHT in
s2 and ADD in s3. The entry does not change between these reads, so a step
always sees one consistent context.

Fields
~~~~~~

Software writes a context's values into the per-track stage registers and
then commits them with DET_COMMIT. The field positions are those of
:doc:`../interface`.

================ ========= =================================================
Register         Bits      Meaning
================ ========= =================================================
DET_STAGE_P1     7:0       P1 = round(64·p1), predictor tap on y_k−1
DET_STAGE_P2     7:0       P2 = round(64·p2), predictor tap on y_k−2
DET_STAGE_ADD    7:0       ADD = round(16·ln(16·σ_c²)), clipped to 0 to 255
DET_STAGE_WEIGHT 3:0       M, weight mantissa
DET_STAGE_WEIGHT 7:4       S, weight shift. The weight M·2^−S stands for
                           16/σ_c²
DET_STAGE_TB0    9:0       T of branch 2c (a_k−4 = −1)
DET_STAGE_TB1    9:0       T of branch 2c+1 (a_k−4 = +1)
DET_COMMIT       3:0       Context c that receives the six values
================ ========= =================================================

Here σ_c² is the variance of the context's prediction error in equalizer
units squared. ADD is 16·ln σ_c² with an offset of 16·ln 16 that keeps it
non-negative down to σ_c² = 1/16, which is the scale of the statistics
engine and of a context reset. Software may use another offset only when it
loads all 16 contexts of the track itself. We normalize the weight so that M lies in 8 to 15, which
keeps the weight within 1/16 of 16/σ_c². A weight that is a pure power of two
would be off by up to a factor of 2^±0.5, and a log2 variance term would
overweight the variance by 1/ln 2, and either of these would cost more than
the error-rate margin of the specification.

The branch constant is the expected value of the filtered sample on branch b:

.. code-block:: text

   T_b = round(s_k - p1*s_k-1 - p2*s_k-2 + mu_c)
   s_j = a_j*T0 + a_j-1*T1 + a_j-2*T2

where p1 = P1/64 and p2 = P2/64 are the stored taps, the bits come from b as
in the Euclidean mode (s_k uses bits 4 to 2, s_k−1 bits 3 to 1 and s_k−2 bits
2 to 0), and μ_c = m_0 − p1·m_1 − p2·m_2 is the context's bias, from the
means m_i of its residuals y_k−i − s_k−i. Software rounds half up and clips
to −512 to 511.

Example
~~~~~~~

Take a target T0 = 32, T1 = 16, T2 = −8 and context c = 12 (binary 1100, so
a_k = +1, a_k−1 = +1, a_k−2 = −1, a_k−3 = −1). The statistics give p1 = 0.41,
p2 = −0.125, μ_c = 1.5 and σ_c² = 40.

* P1 = round(64·0.41) = 26 and P2 = −8, so p1 = 0.40625 and p2 = −0.125.
* ADD = round(16·ln 640) = round(103.4) = 103.
* The weight 16/40 = 0.4 is 12.8·2^−5, so M = 13 and S = 5 (WEIGHT = 0x5D).
* s_k = 32 + 16 + 8 = 56 and s_k−1 = 32 − 16 + 8 = 24. With a_k−4 = −1,
  s_k−2 = −32 − 16 + 8 = −40, and T_24 = round(56 − 9.75 − 5 + 1.5) = 43.
  With a_k−4 = +1, s_k−2 = −56, and T_25 = round(40.75) = 41.

For y_k = 45, y_k−1 = 20 and y_k−2 = −38 the step computes
Y_12 = floor((2880 − 520 − 304 + 32)/64) = 32, then e_24 = −11 and e_25 = −9,
q_24 = floor(13·121/32) = 49 and q_25 = floor(13·81/32) = 32, so BM_24 = 152
and BM_25 = 135. In the Euclidean mode with weight 8·2^−5 both branches have
T = 56 and e = −11, and BM_24 = BM_25 = floor(8·121/32) = 30.

Commit timing
~~~~~~~~~~~~~

A DET_COMMIT request on the unit register bus in cycle t_r is held until the
track's entry next passes the write point, which is between one and four
cycles later. Every step of the track whose word reaches the detector input
after cycle t_r uses the new values of context c and branches 2c and 2c+1,
and every earlier step, including one at the input in cycle t_r itself, uses
the old values. The store acknowledges the commit in the cycle after the
write, so the register access that follows it already sees the new values.

The statistics engine (:doc:`stat`) has a write port of its own with the same
content as a commit. The detector takes it as ``stat_ps_we``,
``stat_ps_track``, ``stat_ps_ctx`` and the six values ``stat_ps_p1`` to
``stat_ps_tb1``, and the store as ``upd_*``. The engine must present a write
in the cycle in which its track's slot is at the detector input, and the write
takes effect for the step of that slot. When both sources write one track in
the same cycle, the engine's write goes first and the register commit waits
for the track's next frame. Its acknowledge then comes one frame later than
usual, which is the longest wait in the table under Register access. The
engine writes a track at most once in any three frames, so a commit never
waits twice.

A register commit and a target refresh of the engine meet on one context
only if the commit lands between the refresh's two reads of it. The later
write wins, as :doc:`stat` describes under Target refresh, and no commit is
lost.

For its target refreshes the engine also reads the store. In every cycle the
store returns on ``pstore_stat_p1`` to ``pstore_stat_tb1`` the six values of
context ``stat_rd_ctx`` of the entry at the write point, which belongs to the
track whose slot is at the detector input. The values are those that the
track's steps use before any write of that cycle.

Context reset
~~~~~~~~~~~~~

A CTX_RESET pulse of a track (``lregs_ctx_reset[t]``, one cycle long, sent by
the lane registers for a write of TRK_CTRL.CTX_RESET) loads
Euclidean-equivalent parameters into all 16 contexts and 32 branch constants
of the track's store. With them a step outside the Euclidean mode computes
Y_c = y_k, and every branch metric is that of the Euclidean mode plus the
same constant ADD_E, up to the saturation at BM_MAX. With the usual weight
of 1/4 only an error of 127 saturates (4032 + 111), so the decisions are
those of the Euclidean mode except where a saturated metric takes part in an
ACS decision.

=========== ==============================================================
Value       Euclidean-equivalent value
=========== ==============================================================
P1, P2      0
ADD         ADD_E of DET_CFG, given below
WEIGHT      EUCLID_WSHIFT in bits 7:4 and EUCLID_WMANT in bits 3:0, from
            DET_CFG
T_b         a_k·T0 + a_k−1·T1 + a_k−2·T2 from DET_TARGET, with the bits
            taken from b as in the Euclidean mode
=========== ==============================================================

ADD_E is the additive term that the Euclidean weight stands for, on the
scale of the contexts that the statistics engine solves. The weight M·2^−S
(M = EUCLID_WMANT, S = EUCLID_WSHIFT) stands for 16/σ_E², so σ_E² =
16·2^S/M, and

.. code-block:: text

   ADD_E  = min(255, max(0, floor((LNE[8+S] - LNM[M] + 4) / 8))), 0 when M = 0
   LNE[x] = round(128 * ln(2) * x)
   LNM[M] = round(128 * ln(M))

This is 16·ln(16σ_E²) in metric units, the ADD that the engine gives a
solved context of variance σ_E² (:doc:`stat`). A track whose contexts are
partly solved and partly reset therefore weighs all of them on one scale,
and a context that has not been solved yet gets no head start over the
solved ones. With the usual weight of 1/4 (M = 8, S = 5, σ_E² = 64), LNE[13]
= 1153 and LNM[8] = 266, so ADD_E = floor(891/8) = 111, and 16·ln 1024 is
110.9. ADD_E lies in 45 (M = 15, S = 0) to 255. The Euclidean mode
(TRK_CTRL.EUCLID) itself keeps ADD = 0 on every branch, because a constant
that is the same for all branches changes no decision.

The pulse is held like a commit until the track's entry next passes the
write point, between one and four cycles later, so the load completes within
one frame. Every step of the track whose word reaches the detector input
after the pulse's cycle uses the new values, and DET_CFG and DET_TARGET are
sampled in the cycle of the write. A second pulse of the track before the
write merges with the first. The entries of the other tracks are not
touched, so their steps go on unchanged.

When a commit or an engine write of the same track reaches the write point
in the cycle of the reset, the reset is applied after it and overwrites it,
and the commit is still acknowledged. Register transfers on the APB are at
least four cycles apart, so such a commit was always requested before the
pulse. The statistics engine must clear the track's update counts on the
same pulse, so that its contexts keep these values until they are solved
again.

As an example, take the target and context of the example above with
EUCLID_WMANT = 8 and EUCLID_WSHIFT = 5. After a reset, context 12 holds P1 =
P2 = 0, ADD = 111 and WEIGHT = 0x58, and T_24 = T_25 = 32 + 16 + 8 = 56. For
y_k = 45 the step computes Y_12 = 45, e = −11, q = 30 and BM_24 = BM_25 =
141, the Euclidean metric 30 plus ADD_E.

Register access
~~~~~~~~~~~~~~~

The store answers the unit register bus for offsets 0x200 to 0x218,
0x300 to 0x3FC and 0x400 to 0x47C. It expects at most one request
outstanding, as the lane register block issues them.

================= ==================================== ====================
Offsets           Access                               Acknowledged
================= ==================================== ====================
0x200 to 0x214    Stage registers, read and write      Next cycle
0x218             Commit, reads return zero            2 to 9 cycles later
0x300 to 0x3FC    DET_CTX[c] at 0x300 + 16c: P1, P2,   2 to 5 cycles later
                  ADD and WEIGHT at +0, +4, +8, +12
0x400 to 0x47C    DET_TB[b] at 0x400 + 4b              2 to 5 cycles later
================= ==================================== ====================

A read of DET_CTX or DET_TB waits for the track's entry at the write point and
returns the values that the track's steps from then on use. Writes to
DET_CTX and DET_TB are acknowledged and ignored. Every register reads zero
above its field. After reset the whole store and the stage registers are zero.

ACS and path metrics
--------------------

The ACS ring holds each track's 16 path metrics PM[s] as unsigned 16-bit
numbers modulo 2^16 (PM_W = 16). The metrics are never normalized. Two of them
are compared by the sign of their difference modulo 2^16, read as a signed
16-bit number.

Recursion
~~~~~~~~~

For a valid step the ring computes, for every state s:

.. code-block:: text

   cand0 = (PM[{s[2:0],0}] + BM_2s)   mod 2^16
   cand1 = (PM[{s[2:0],1}] + BM_2s+1) mod 2^16
   D     = cand0 - cand1, as a signed 16-bit number
   dec_s = 1 if D > 0, else 0
   PM[s] = cand1 if dec_s = 1, else cand0
   Δ_s   = min(15, |D| >> DELTA_SHIFT)

A tie (D = 0) takes decision 0. The best state is the state with the smallest
new path metric, and on a tie the lowest state number. With r[s] = (PM[s] −
PM[0]) mod 2^16 read as a signed number, it is the first s at which r[s] is
smallest. A word with valid low leaves its track's path metrics unchanged.

Range
~~~~~

Any state reaches any other in exactly four steps, and every branch metric
lies in 0 to BM_MAX. The spread of a track's path metrics is therefore at
most 4·BM_MAX, and two candidates differ by at most 5·BM_MAX = 20475, which
is below 2^15. The signed differences above are therefore exact, and W = 16
is the narrowest width with 5·BM_MAX < 2^(W−1).

The proof works with a stronger bound that holds from one step to the next.
If two states agree in their n lowest bits, their path metrics differ by at
most (4 − n)·BM_MAX. States that agree in n low bits have predecessors that
agree in n + 1 low bits, which gives the step. Zero metrics after a restart
meet the bound, and a step without a valid word keeps it. The bound is
stated on modulo differences, so it carries over from one step to the next
only if the 16 metrics also fit one window of the modulo range. That holds
when three times the spread stays below the range, 12·BM_MAX < 2^W, which
W = 16 meets (49140 < 65536). At a narrower width the solver finds metrics
that meet every pairwise bound and still wrap around the circle.

The formal job ``acs_spread`` proves the bound on ``rft_sova_acs`` for
arbitrary branch metrics in 0 to BM_MAX, valid words, restarts and resets,
at W = 16 and BM_W = 12, by induction of depth 2. The solver takes one pair of
states at a time, so the job has one task per pair (``pair_U_V``, 120 tasks),
each of which assumes the bound on ring register a0 and proves it, and the
spread, for its pair on a1. The ``copy`` task proves that a2, a3 and a0 are
delayed copies of a1, which closes the induction, because the bound that a
pair task assumes on a0 is the one that all pair tasks proved on a1 three
cycles before. With the bound assumed on a1 to a3, the ``quad_Q`` tasks prove
the four group minima and the ``best_S`` tasks prove that no state undercuts
the best state, or ties with it from below. The simulation checks the same
bound, the spread and the best state on all four ring registers in every
cycle.

Ring and output word
~~~~~~~~~~~~~~~~~~~~

The ring has four registers a1, a2, a3 and a0 of 16 path metrics each. The 16
ACS units read a0 and the ``bmu_*`` word, and write a1 in one cycle, which is
two 16-bit additions and a select. The metrics then go around through a2, a3
and back to a0, so a track's recursion closes within its frame. Δ is formed in
the same cycle as the new metrics and registered beside a1, so only 4 bits per
state are kept instead of the 16-bit difference. A negative difference is inverted
rather than negated, and the one that the negation would add is added to the
four kept bits only when every bit that DELTA_SHIFT shifts out is zero, which
gives exactly ``min(15, |D| >> DELTA_SHIFT)``. The best state is found in a2 and
a3 with a tree of 15 modulo comparisons.

=============== ===== =====================================================
Field           Bits  Meaning
=============== ===== =====================================================
``acs_valid``   1     A step of the track was taken
``acs_track``   2     Slot of the word
``acs_dec``     16    dec_s in bit s
``acs_delta``   64    Δ_s in bits 4s+3 to 4s
``acs_y``       8     The step's sample y_k
``acs_flags``   3     The step's flags, as they came in
``acs_best``    4     Best state after the step
``acs_restart`` 1     The track restarted before this word, valid or not
=============== ===== =====================================================

Example
~~~~~~~

For state s = 12 the predecessors are 8 (d = 0) and 9 (d = 1). With PM[8] =
65530 (that is −6), PM[9] = 3, BM_24 = 152 and BM_25 = 135, cand0 = 146,
cand1 = 138 and D = 8, so dec_12 = 1, PM[12] = 138 and, with DELTA_SHIFT = 2,
Δ_12 = 2.

Verification
------------

The testbench ``tb_sova_bmu`` drives the branch metrics, the store and the
ACS ring and compares every ``bmu_*`` and ``acs_*`` word of a valid step, and
every register answer, with the reference model. Its tests are in
``dv/tests/sova_bmu.txt``. The whole detector is tested by ``tb_sova``, which
:doc:`sova_traceback` describes.

====================== ======================================================
Test                   Stimulus
====================== ======================================================
``sova_bmu_predict``   Predictor mode on four tracks at full rate, commits
                       landing around a word of their track, read-back under
                       traffic
``sova_bmu_euclid``    Euclidean mode at mixed rates, weight, shift and target
                       changes between steps
``sova_bmu_mixed``     Raw field values over their whole ranges, restarts,
                       mode changes, writes to read-only offsets (also from
                       random flop contents as ``sova_bmu_randinit``)
``sova_bmu_maxmetric`` Every metric at BM_MAX, so every path metric wraps
``sova_bmu_ctxreset``  Context resets under traffic: one track alone with full
                       read-back, two tracks in one cycle, two pulses in one
                       frame, a reset meeting a commit at the write point from
                       either side, and a reset of a Euclidean track that then
                       leaves the Euclidean mode. Track 3 is never reset, and
                       the model must give it the same words without the
                       resets. The weight is random, and the Euclidean track
                       must then give its Euclidean metrics plus the ADD_E
                       of that weight
====================== ======================================================

The bound checkers ``rft_chk_pstore`` and ``rft_chk_acs`` run in these tests
and at the top level. They assert that the slots advance from the first
cycle after reset, that a write changes one whole context, that a context
reset is applied in its track's slot within one frame and only after a pulse,
that the ACS word is the branch-metric word three cycles later, and the
path-metric bound.
