Servo demodulator
=================

The servo demodulator reads the timing-based servo bands of the tape with
four servo readers and turns the stripe times into two position samples, a
speed sample and one LPOS bit per servo frame. It is a companion block inside
``rft_rdc`` with its own sample input (``servo_sample``, ``servo_frame``), its
own AXI4-Stream output (``m_servo_*``) and a register block of its own. It
shares only the clock, the reset, the APB port and the interrupt with the
read channel, and no data passes between the two.

The demodulator is slot-locked like a lane. The servo input carries one
sample per cycle in head order, so each head is sampled at 83.33 MS/s and
owns one slot of every four-cycle frame. Per-head state lives in four-entry
rings and each head is read and written only in its own slot, so a head's
records are bit-identical whatever the other heads carry. The only shared
resource that is not slot-locked is the output FIFO, in which each head owns
two entries.

Structure
---------

============== ==========================================================
Module         Work
============== ==========================================================
rft_servo      Servo top: the units below and their wiring
rft_srv_cond   Input slots, DC removal, moving sum, amplitude, threshold
rft_srv_pulse  Extrema, pulse times, stripe pairing
rft_srv_div    Divider shared by the fractions and the ratios
rft_srv_frame  Frame ring of the heads: bursts, pitch, frame timing, D
rft_srv_burst  Stripe interval, burst timeout and frame window compares
rft_srv_search SEARCH interval history, pitch and 5-5-4-4 pattern match
rft_srv_lock   LOCK burst placement, frame verdict, pitch and LPOS bit
rft_srv_sums   Frame accumulators (rft_srv_acc, rft_srv_weights)
rft_srv_close  Close word to the LPOS framer and ratios, head status
rft_srv_lpos   LPOS word framer
rft_srv_pos    Ratios, PES, speed and the record
rft_srv_out    FIFO with two entries per head, round-robin stream
rft_srv_regs   Servo registers, counters and interrupt status
============== ==========================================================

Every unit but the FIFO and the registers is slot-locked: a word at stage k
in cycle t belongs to head (t − k) mod 4, carries its head index, and a bound
checker asserts that the index matches the slot.

Servo format
------------

A servo frame is 200 µm of tape and holds four bursts of stripes written at
an azimuth of +θ (``/``) or −θ (``\``). In tape coordinates x, measured in the
forward direction from the first stripe of A, and for a reader that sits y
off the band centre, the stripe centres are

=========== ===== ======= ==================================
Burst       Kind  Stripes Centre of stripe i (i from 1)
=========== ===== ======= ==================================
A           ``/`` 5       5·(i − 1) + y·tan θ
B           ``\`` 5       d0 + 5·(i − 1) − y·tan θ
C           ``/`` 4       100 + 5·(i − 1) + y·tan θ
D           ``\`` 4       100 + d0 + 5·(i − 1) − y·tan θ
=========== ===== ======= ==================================

in µm, so the A-to-B and C-to-D distances are d(y) = d0 − 2·y·tan θ and the
A-to-C and B-to-D distances are 100 µm whatever y is. The default format has
θ = 6°, d0 = 50 µm, a stripe pitch of 5 µm, a stripe width of 2.1 µm and a
frame of 200 µm. The testbench keeps y within ±40 µm, so d lies between
41.6 and 58.4 µm and the bursts never overlap.

One LPOS bit is written in each frame by moving stripes 2 and 4 of A and of
B along the tape by Δ = 0.25 µm: for a 1, stripe 2 moves by −Δ and stripe 4
by +Δ (apart), and for a 0 stripe 2 moves by +Δ and stripe 4 by −Δ
(together). A and B move alike, so the A-to-B distance of equal-numbered
stripes does not change with the bit. An LPOS word is 36 frames: the 8-bit
sync pattern (``SRV_SYNC``, reset 0xE8) and 28 data bits, each sent most
significant bit first in the forward direction.

Each stripe is a magnetized bar. The reader senses flux, so the readback is a
function of the reader's position on the tape and the stripe's lower edge (in
x) gives a positive pulse and its upper edge a negative one. Forward motion
meets the lower edge first, and reverse motion the upper edge, so a stripe's
first pulse is positive in the forward direction and negative in reverse.

The 5-5-4-4 burst pattern is fixed. Every other figure above is the default
of a register or a property of the tape that the registers' defaults assume.
At the speeds of the specification, 1 to 12 m/s, a head sees 35 to 420
samples between two stripes of a burst and 1,389 to 16,667 samples in a frame.

Heads, directions and time
--------------------------

Head h owns slot h. The sample in the cycle in which ``servo_frame`` is high
belongs to head 0, and the next three cycles carry heads 1, 2 and 3. After
a reset the first cycle out of reset is slot 0 until a ``servo_frame`` says
otherwise. If
``servo_frame`` arrives in a cycle that the demodulator does not expect to be
slot 0, it takes the new position and every enabled head restarts as on a
new enable.

Each head has an enable and a direction bit (``SRV_CTRL``). The direction is
taken when ENABLE rises, so a change of REVERSE while the head runs takes
effect at the next enable. A head counts its own samples from the enable on,
modulo 2^16, and this count n is the head's time base. Every time stamp is a
sample count with fraction bits, modulo 2^16 samples in its integer part,
which holds 3.9 frames at 1 m/s. Every time difference used below is shorter
than 2^15 samples at the speeds of the specification, so differences are
taken modulo the stamp's width and read as unsigned. The two exceptions are
the offsets from the frame start, o and (n << 7) − F below, which are read as
signed 23-bit values because a burst may start shortly before F.

The frame logic sees a head once per sample, in a visit that carries the
head's count n and at most one stripe time s. The pulse rules leave at least
one visit without a stripe after every visit with one.

In reverse, the bursts arrive as D C B A and the stripes of each burst from
its upper end. The head names the bursts from the arrival order D C B A,
numbers the stripes of a burst from the far end, and uses the negated stripe
time τ = −s (modulo 2^23) in every formula of a frame. Every formula below is
then written in forward geometry and gives the same value in both
directions. Burst segmentation, timeouts and frame windows work on the real
time s, in which intervals are always positive.

Conditioning
------------

A head takes the sample of port cycle c (the cycle in which it is on
``servo_sample``) when its ENABLE is high in cycle c, and its first sample
after an enable is n = 0. A head that took its previous sample and saw
ENABLE low in any cycle since then ignores the sample of cycle c too, so
that a disable shorter than a frame still restarts the head. A
``servo_frame`` that realigns the slots in cycle c0 makes every head ignore
the samples of cycles c0 to c0 + 3, so head h restarts with its sample of
cycle c0 + 4 + h.

For each sample x (8-bit two's complement) of an enabled head, the DC
estimate c (16-bit signed, 8 fraction bits, 0 at enable) is removed and then
updated::

    u     = x − (c >>> 8)                         (9-bit signed)
    c     = c + (((x << 8) − c) >>> DC_SHIFT)     (skipped when DC_SHIFT = 0)

A moving sum over 2^D samples smooths the signal and is taken once per 2^D
samples (integrate and dump). The window of a filtered sample y_k holds the
2^D samples up to and including sample n_k, and the sum is scaled to eight
samples so that the threshold does not depend on D::

    y_k = (u[n_k − 2^D + 1] + … + u[n_k]) << (3 − D)      (12-bit signed)

The first window after an enable starts with the head's first sample, with
D from PITCH_INIT by the rule of the smoothing length. A change of D that the
frame logic makes in its visit of sample m reaches the conditioning with
sample m + 3, and the first window that starts with that sample or later
uses the new D. The filtered samples before the change are then forgotten,
so the next extremum can be found from the third window at the new D on.

A peak-amplitude tracker A (24-bit unsigned, 12 fraction bits) is updated by
every filtered sample with m = ``|y_k|``::

    A = A + (((m << 12) − A) >> 2)     if (m << 12) > A
    A = A − (A >> AMP_DECAY)           otherwise

and is set to AMP_INIT << 12 at enable. The detection threshold is::

    thr = max(THR_MIN, ((A >> 12) · THR_FRAC) >> 4)

Pulses
------

When y_k arrives, y_{k−1} is tested as an extremum against its neighbours
y_{k−2} and y_k, with thr formed from A after its update by y_{k−1}. It is a
positive pulse when y_{k−1} > thr, y_{k−1} > y_{k−2} and y_{k−1} ≥ y_k, and a
negative pulse when y_{k−1} < −thr, y_{k−1} < y_{k−2} and y_{k−1} ≤ y_k.

The fraction of a pulse comes from the parabola through the three samples,
δ = (y₋₁ − y₊₁) / (2·(y₋₁ − 2·y₀ + y₊₁)) in filtered samples. With
p = y₋₁ − y₊₁ and q = y₋₁ − 2·y₀ + y₊₁, the extremum rules give
``|p| ≤ |q|`` and q ≠ 0, and the fraction is taken to six bits with
truncation::

    f = floor(32 · |p| / |q|)                      (0 to 32)
    δ = f / 64, negative when p and q differ in sign

f is computed by the divider below, not by a divide operator. The pulse time
in samples, with 6 fraction bits and modulo 2^22, corrects for the moving
sum's delay of (2^D − 1)/2 samples, so a change of D does not move the time
base::

    t = (n_{k−1} << 6) − ((2^D − 1) << 5) ± (f << D)

The first polarity of a stripe is positive forward and negative in reverse.
A pulse of the first polarity opens a stripe at its time t₁ and replaces any
stripe that is still open. A pulse of the other polarity closes the open
stripe if (t₂ − t₁) is at most the pairing limit, and is dropped otherwise.
Either way no stripe is open after it. The limit is (3 · P_int) << 4,
three quarters of the tracked pitch, while the head is in LOCK, and
256 << 6 (256 samples) in SEARCH, which spans the two pulses of a stripe at
every speed of the specification whatever PITCH_INIT says. The two pulses
of a stripe are 0.42 pitch apart, and the LOCK limit leaves room for a P
that is 13 % low after SEARCH or trails a slowing tape. The stripe time is
the mean of the two pulse times, with 7 fraction bits and modulo 2^23::

    s = ((t₁ << 1) + (t₂ − t₁)) mod 2^23

The pulses found when y_k arrives get their fraction in the head's next
visit, so the stripe of a closing pulse reaches the frame logic one visit
later, in the visit of sample n_k + 1. That visit carries the count n_k, so
the stripe belongs to sample n_k and s lies before n_k << 7. Every visit of
the frame logic carries the count of the sample before it in the same way.

Divider
-------

One divider serves the pulse fractions and the position ratios of all four
heads. It is slot-locked: a head uses it only in its own slot, and its state
for each head lives in a ring. A fraction takes one visit, and a head can
start one fraction in each of its visits, so a pulse is never delayed or
dropped however close the next one comes. A ratio is a restoring division of
16 quotient bits::

    r = floor(N · 2^16 / Dn)            for 0 ≤ N < Dn, with N, Dn < 2^23

and runs over as many visits as the datapath needs, in visits in which the
head starts no fraction. A head asks for its two ratios at the close of a
frame, which falls in the gap between frames, where the head has at least 86
visits at 12 m/s before its next pulse. The divider finishes both ratios of
a frame within 12 visits when no fraction meets them, and a checker asserts
that a head never closes a frame while its ratios of the previous frame are
still running.

The divider has four stages, one for each cycle of a visit. A fraction runs
as the division of ``|p|`` by ``2·|q|`` to eight bits, two restoring steps
of 15 bits in each stage, of which f keeps the upper six. A ratio gets one step
of 24 bits in each stage, four quotient bits a visit, and takes four
visits. The next ratio or the record follows in the visit after a result,
so without fractions both ratios of a frame are done ten visits after the
close. A restart of the head cancels its ratios.

Bursts and pitch
----------------

Each head tracks the in-burst stripe pitch P (21-bit unsigned, 7 fraction
bits). A stripe starts a new burst when no burst is open or when its interval
I = s − s_last from the previous stripe (real time) exceeds 1.5·P
(P + (P >> 1)), and it ends the open burst first. Otherwise it joins the open
burst, and a joining stripe with I < P >> 1 is an extra stripe. A burst also
ends when no stripe follows within 2·P of its last one, that is in a visit
with ((n << 7) − s_last) > 2·P. This timeout is tested only in visits without
a stripe, and not in the visit right after a burst's first stripe. I is
always judged against P as it stood before the stripe.

In SEARCH the pitch is taken from the data. The head keeps its last eight
stripe intervals (I >> 4, in samples with 3 fraction bits, saturated at
2^16 − 1) and sets P to the smallest of them, shifted to 7 fraction bits,
from the eighth interval on. Before that P is PITCH_INIT << 7. Every stripe
in SEARCH that has a previous stripe gives an interval, except the stripe
that ends the group that takes the head into LOCK. The first stripe after an
enable or a loss has none. A frame has 14 in-burst
intervals and only 4 gaps, so the smallest of eight consecutive intervals is
always an in-burst one, and the head acquires whatever the register says.

In LOCK the pitch is tracked at each good frame from the unshifted stripes 1
and 5 of A and B, which span 8 pitches::

    Ī = S8 >> 3 = ((a5 − a1) + (b5 − b1)) >> 3
    P = P + ((Ī − P) >>> 1)

Smoothing length
----------------

The head picks D from its pitch. At enable, D is 0 for PITCH_INIT below 80,
1 below 160, 2 below 320 and 3 otherwise. Afterwards, with P_int the integer
part of P, the head raises D by one when D < 3 and (P_int >> D) ≥ 80, and
lowers it by one when D > 0 and (P_int >> D) < 32, at most one step at a time.
While a head is disabled, its state and P read 0, and the frame logic keeps
D at its enable value, so the conditioning sees no change of D when the head
starts. SRV_STATUS shows the D of a disabled head as 0.
The band from 32 to 80 gives the hysteresis, and with it a pulse spans about
6 to 16 filtered samples at any speed. The rule is applied once at the end
of every visit in which a burst ended in SEARCH or a frame closed in LOCK,
with P as it is after that visit, so D only changes in the gap after a burst.

Frame sync
----------

A head leaves reset and every enable in SEARCH, with no stripe open and no
burst history. In SEARCH it matches the sizes of its last four closed bursts
against 5-5-4-4 forward (A B C D) or 4-4-5-5 in reverse (D C B A), and the
four bursts must hold no extra stripe. On a match the head enters LOCK, and
the matched group sets the frame timing:

* the frame period T = 2·(τ(c1) − τ(a1)) mod 2^23, from stripe 1 of A and of
  C (in reverse the last stripe to arrive of each burst), and
* the start of the next frame F = (F₀ + T) mod 2^23, where F₀ is the real
  time of the first stripe to arrive of the group.

The matched group itself gives no record, so the first record of a head is
that of the frame after lock.

In LOCK each burst is given a position in the frame from the real time of
its first stripe relative to F, o = s − F. The burst is placed in the visit
after that of its first stripe, which never carries a stripe, with F as it
stands after that first visit. The window edges are T >> 4 (T/16), T >> 3
(T/8), (3·T) >> 3 (3T/8), (5·T) >> 3 (5T/8) and T − (T >> 4) (15T/16):

===================== ========= ==================== =====================
o                     Position  Forward burst        Reverse burst
===================== ========= ==================== =====================
−T/16 to below T/8    0         A                    D
T/8 to below 3T/8     1         B                    C
3T/8 to below 5T/8    2         C                    B
5T/8 to below 15T/16  3         D                    A
===================== ========= ==================== =====================

A burst that starts before −T/16 or at 15T/16 or later is a stray burst and
makes the frame bad, and so does a second burst in one position. The stripes
of a stray or second burst are not added into the sums. The frame closes
when the burst in position 3 ends, or on time, once (n << 7) − F ≥
T − (T >> 4) in a visit in which no burst is open after the burst timeout.
Like the burst timeout, the close on time is not tested in a visit with a
stripe or in a placement visit. Because of it a burst seldom starts at 15T/16
or later of an open frame. At most one frame closes per visit.

The stripes of each burst are numbered in arrival order forward, and from the
far end in reverse (number = size − arrival index + 1, with size 5 for A and
B and 4 for C and D). A stripe beyond its burst's size makes the frame bad.
Each numbered stripe adds its negated-or-not time τ, with the weights of the
table, into six accumulators, each 23 bits and modulo 2^23:

=========== ==================================================== ==========
Accumulator Sum                                                  Read as
=========== ==================================================== ==========
N1          (b1 − a1) + (b2 − a2) + (b3 − a3) + (b4 − a4)        unsigned
D1          2·(c1 − a1) + 2·(c3 − a3)                            unsigned
N2          (d1 − c1) + (d2 − c2) + (d3 − c3) + (d4 − c4)        unsigned
D2          2·(d1 − b1) + 2·(d3 − b3)                            unsigned
L           2·(a4 − a2) + 2·(b4 − b2) − (a5 − a1) − (b5 − b1)    signed
S8          (a5 − a1) + (b5 − b1)                                unsigned
=========== ==================================================== ==========

The weights of each sum add up to zero, so the wrap of τ cancels and each
result is exact modulo 2^23. Only stripes that the LPOS shift leaves unmoved
enter the parallel intervals (stripes 1 and 3 of A and B), and the chevron
sums N1 and N2 pair equal-numbered stripes, whose distance the shift does not
change.

A frame is good when each position holds exactly one burst of its size, no
burst holds an extra stripe and no stray burst came. A good frame updates the
frame period to T = D1 >> 1 and the next start to F = F₀ + T, with F₀ the real
time of its position-0 burst's first stripe, and updates P as above. A bad
frame keeps T and P and flywheels: F = F + T. All these sums are modulo 2^23.
After LOSS_COUNT bad frames in a row (LOSS_COUNT = 0 counts as 1) the head
returns to SEARCH and raises the LOSS event. It then drops its stripe, burst
and interval history as at an enable, including a burst that is still open,
and keeps P and D. P stays until eight new intervals are seen.

Position, speed and LPOS bit
----------------------------

At a frame close the head forms::

    r1 = floor(N1 · 2^16 / D1)       valid when the frame is good and N1 < D1
    r2 = floor(N2 · 2^16 / D2)       valid when the frame is good and N2 < D2
    PES = sat16(((r − R0) · K) >>> 12)     0 when not valid
    speed = min(D1 >> 7, 0xFFFF)           0 in a bad frame

r − R0 is a 17-bit signed difference and K is signed, so PES is in units of
1/256 µm with the reset values K = −7611 and R0 = 0x8000 (r₀ = 0.5): one unit
of r is 100 µm / (2·tan θ) = 475.7 µm of lateral position. The speed sample is
the A-to-C interval in samples with 2 fraction bits, which software scales by
100 µm and the sample rate.

The ratios run in the divider after the close, and the record is made with
the last PES. A frame whose record is still being formed when its head is
disabled or restarts (realign) makes no record, and the first record after a
restart has FRAME 0.

The LPOS bit is 1 when L > 0 in a good frame, and it is erased when the
magnitude of L is below (P · LPOS_THR) >> 6, with the P of the frame before
the close updates it. In a bad frame the bit is 0 and erased, and the sums of a bad frame are
not specified. With the format's Δ, L is
±2 µm of tape, 0.4 pitch, and the reset LPOS_THR of 12 erases below 0.19
pitch.

LPOS words
----------

Each frame that closes while its head is enabled and in LOCK (the frame of
each record, the one that ends in a loss included) shifts its LPOS bit and
its erasure into a 36-bit window. A word is found

* forward, when the oldest 8 bits equal SRV_SYNC and at most one of them
  is erased. The data are the 28 newest bits, the oldest first as bit 27;
* in reverse, when the newest 8 bits equal SRV_SYNC with its bit order
  reversed and at most one of them is erased. The data are the 28 oldest
  bits, the newest of them first as bit 27.

An erased bit of a good frame still carries the sign of L, which at the
format's Δ is wrong far less often than the bit is erased, so one erased
sync bit is allowed. A bit of a bad frame is 0 and erased, so a sync
pattern that takes a bad frame must have a 0 in its place.

A word needs 36 bits shifted in since the head entered LOCK, and after a word
the framer ignores matches for the next 35 bits. The count restarts in every
visit in which the head is not in LOCK. SRV_LPOS_WORD.VALID is cleared when
ENABLE rises, and DATA and ERASED keep their values until the next word. The word goes to
SRV_LPOS_WORD with its erased flag set when any of its 28 data bits was
erased, and raises the WORD event (and the ERASED_WORD count when flagged).

Output
------

Each head sends one 64-bit record for every frame that closes in LOCK, good
or bad, on ``m_servo_tdata`` with ``m_servo_tlast`` high.

======= ============ ====================================================
Bits    Field        Meaning
======= ============ ====================================================
1:0     HEAD         Head
9:2     FRAME        Frame count of the head, 0 for the first record
                     after enable, modulo 256
25:10   PES1         Position sample from r1, signed, 1/256 µm
41:26   PES2         Position sample from r2, signed, 1/256 µm
57:42   SPEED        A-to-C interval, samples with 2 fraction bits
58      PES1_VALID   PES1 is valid
59      PES2_VALID   PES2 is valid
60      LPOS_BIT     LPOS bit of the frame
61      LPOS_ERASED  LPOS bit erased
62      BAD          Bad frame
63      LOCK         Head in LOCK after this frame (0 on the frame that
                     ends in SERVO_LOSS)
======= ============ ====================================================

The records wait in a FIFO of eight entries in which each head owns two. A
head's two entries hold every record of the head that was accepted and whose
transfer has not completed, including the one on the port. A record is
accepted or dropped in the cycle in which it is made, on the occupancy of its
own head at the start of that cycle, so a transfer of the same head that
completes in that cycle does not make room for it. A dropped record raises
the OVERFLOW event of its head. Whether a record is dropped therefore never
depends on the other heads.

The port shows the oldest record of one head. A record made in cycle t can be
on the port from cycle t + 1 on. At every clock edge at which the port is idle
or a transfer completes, the port moves to the first head after the head of
the last transfer (head 3 after reset) that holds a record after that edge.
The search counts the head of the last transfer itself last, and it includes
a record accepted in the cycle before the edge. For example, when a transfer
of head 0 completes while heads 0 and 2 each hold another record, head 2's
record is sent next and head 0's after it. ``m_servo_tvalid`` is high
exactly while any head holds a record, and the record on the port does not
change until it is taken. A head's records leave in the order they were made.
``m_servo_tdata`` is not defined while ``m_servo_tvalid`` is low.

A head disabled at run time produces no record from cycle S + 2 of the write
on, including one whose frame had closed. Its records already in the FIFO are
still sent. The other heads are not affected.

Events and counters
-------------------

Each head raises six kinds of event. Each kind has one 16-bit counter for
the block, which counts the events of all four heads, saturates at 0xFFFF
and is cleared by any write (type RC). Each head has four interrupt status
bits (W1C) with an enable each. At most one event of a kind is raised in a
cycle, because frames close, words are found and records are made one head
at a time, so a counter steps by at most one.

============ =========== =====================================================
Event        Status bit  Raised in the cycle in which
============ =========== =====================================================
FRAME        none        A record is made, before the FIFO decides
BAD_FRAME    3           A record with BAD set is made
LOSS         0           The frame logic closes the frame that ends LOCK
WORD         1           The LPOS framer reports a word
ERASED_WORD  none        The LPOS framer reports a word with an erased bit
OVERFLOW     2           A record is dropped (the cycle in which it is made)
============ =========== =====================================================

An event raised in cycle e sets its status bit from cycle e + 1 on and is in
the counter from cycle e + 1 on. A counter write or a W1C status write takes
effect at the edge that ends cycle S + 1, and an event raised in that cycle
wins: the bit stays set and the counter reads 1. A write to a counter clears
it whatever the data, and a write to SRV_IRQ_STATUS clears the bits written
as 1.

The servo's interrupt request is set from cycle e + 2 on while a status bit
of any head is set together with its enable, and it is bit 9 of
GLB_IRQ_SUMMARY, so ``irq`` follows from cycle e + 3 on. A write of an
enable that finds its status bit set raises the request from cycle S + 3 on.

Budgets
-------

The whole demodulator, four heads, has a line of 15,000 cells in
``syn/budget.tsv`` and no macro. Every stage meets 3.0 ns at the slow corner.
