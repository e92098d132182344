Post-processor
==============

The post-processor (``rft_ppp``) sits between framing and the segment buffer.
It checks the even parity of every codeword, scores a register-loaded list of
signed error events against the equalized samples, and when parity fails it
flips the bits of the most likely event with an odd number of flips. Like
framing it is slot-locked, and each track's correlator state sits in rings of
four registers, so a track's corrections depend only on its own decisions.

The unit comes out of reset disabled (GLB_PPP_CFG.ENABLE = 0). It then passes
the framing word through unchanged, one cycle later, raises no event and
leaves PARITY_FAIL to framing, so the lane reads as one without the unit.
The rest of this chapter describes the enabled unit.

Ports
-----

========================= ==== =================== ==========================================
Port                      Dir  Width               Description
========================= ==== =================== ==========================================
``frm_dec_valid``         in   1                   Word carries a decision of any kind
``frm_valid``             in   1                   Word carries a codeword bit
``frm_track``             in   SLOT_W              Slot of the word
``frm_bit``               in   1                   Hard decision, 1 for +1
``frm_y``                 in   Y_W                 Equalized sample of the decision
``frm_rel``               in   REL_W               Reliability
``frm_flags``             in   FLAG_W              Flags with carried flags
``frm_dec_flags``         in   FLAG_W              Flags of the decision alone
``frm_bitpos``            in   CW_BIT_W            Position in the codeword
``frm_row``               in   ROW_W               Row of the codeword
``frm_seg_flags``         in   3                   {UNSYNC, RESYNC, SYNC}
``frm_parity``            in   PAR_W               Parity status, on bit 63
``stat_target``           in   32·TPL              {T2, T1, T0} per track
``lregs_trk_ctrl``        in   32·TPL              TRK_CTRL per track (ENABLE)
``ppp_cfg``               in   32                  Image of GLB_PPP_CFG
``ppp_event_list``        in   32·NUM_PPP_EVENTS   Images of GLB_PPP_EVENT[0..7]
``ppp_valid`` to          out  as ``frm_*``        Codeword word for the segment buffer
``ppp_parity``
``ppp_active``            out  TPL                 Track has codeword bits in the delay
``ppp_event``             out  EVT_W               PARITY_FAIL and CORRECTED, one cycle
``ppp_event_track``       out  SLOT_W              Slot the events belong to
========================= ==== =================== ==========================================

The output word has the fields ``valid``, ``track``, ``bit``, ``rel``,
``flags``, ``bitpos``, ``row``, ``seg_flags`` and ``parity`` with the same
meaning as the framing word. In the enabled unit the word that leaves in
cycle t + 4 (PPP_LATENCY) belongs to the slot of the framing word of cycle t,
so the output is slot-locked. The lane sends ``ppp_event`` to the lane
registers next to the framing events, and while the unit is enabled it masks
framing's PARITY_FAIL there. Every output is a register and is zero in
reset.

Registers
---------

**GLB_PPP_CFG**

====== ========== =================================================================
Bits   Field      Meaning
====== ========== =================================================================
7:0    THRESH     Largest metric loss a correction may cost (unsigned)
11:8   REL        Reliability given to every flipped bit
16     ENABLE     1 runs the correlator and the delay, 0 passes the word through
====== ========== =================================================================

**GLB_PPP_EVENT[i]**

====== ========== =================================================================
Bits   Field      Meaning
====== ========== =================================================================
7:0    MASK       Flip mask, bit n flips the decision n places before the newest
15:8   SIGN       Decided bit that each flip expects, 1 for a decided 1
16     EN         The event takes part
====== ========== =================================================================

Both registers reset to zero. The event list and the target enter the energy
table within 330 cycles (see below), and THRESH, REL and ENABLE act at once,
so software changes them only while no track of the block is in a sector.

Metric
------

We score an event by how much closer the corrected bits would bring the ideal
samples to the equalized ones. With decided bits â (±1), ideal samples ŝ and
an error event that changes the ideal samples by Δs, that gain is

.. code-block:: text

   |y - ŝ|² - |y - ŝ - Δs|² = 2·<w, Δs> - |Δs|²,   w = y - ŝ

Each flip changes a bit by −2â, so Δs is the target response to these ±2
changes and 2·<w, Δs> = −4·Σ â_j·V_j over the flipped bits, with
V_j = T0·w_j + T1·w_j+1 + T2·w_j+2 the target-matched error. Since T = A·g
this is the corrected metric of :doc:`../design`, −4A·Σ â·v minus the energy
of the A-scaled response. A positive metric means the event is more likely
than the decision.

Arithmetic
~~~~~~~~~~

All values are integers, two's complement unless stated. T0, T1 and T2 are
the signed byte fields of the track's ``stat_target``, and a_k is the decided
bit k of the track taken as +1 for 1 and −1 for 0.

======= ====== ===================== ===========================================
Value   Bits   Range                 Meaning
======= ====== ===================== ===========================================
ŝ_k     10     −384 to 384           Ideal sample of the decided bits
w_k     11     −512 to 511           Residual
V_j     19     −196,608 to 196,608   Target-matched error
Q_j     12     −2048 to 2047         Scaled and saturated V_j
E_e     17     0 to 92,160           Energy of event e, metric units
M       18     −108,544 to 16,384    Metric of one placement of one event
======= ====== ===================== ===========================================

.. code-block:: text

   ŝ_k = a_k*T0 + a_k-1*T1 + a_k-2*T2
   w_k = y_k - ŝ_k
   V_j = T0*w_j + T1*w_j+1 + T2*w_j+2
   Q_j = min(2047, max(-2048, floor(V_j / 16)))

The metric unit is 64 squared equalizer units, so Q carries a factor of 16
and the factor 4 of the formula is folded in. An event e with mask m and signs
σ (σ_n = +1 for SIGN bit n set, −1 otherwise) placed with its bit 0 on
decision j scores

.. code-block:: text

   M_e(j) = -Σ σ_n*Q_j-n - E_e          over every n with m_n = 1

   e'_p  = -2*σ_7-p  if m_7-p = 1, else 0           p = 0 .. 7
   Δs_q  = T0*e'_q + T1*e'_q-1 + T2*e'_q-2          q = 0 .. 9, e' = 0 outside
   E_e   = floor(Σ Δs_q*Δs_q / 64)

The sum of M always fits in 18 bits, so nothing saturates after Q. The unit
keeps E saturated at 32,767. An event with a larger energy scores below zero,
so it can never be corrected and never displaces an event that can, and the
outcome is the same as with the exact E. The
energy does not depend on j, because the event is only tested where the
decided bits equal its signs (a_j-n = σ_n for every flip). It does depend on
the signs, and each track has its own energies because each track has its
own target.

A track's histories (the last ten decided bits, two residuals, seven values
of Q and the codeword positions of two decisions) are cleared while its
TRK_CTRL.ENABLE is low. Cleared bits read as −1, and cleared residuals and
Q as zero. Only words with ``frm_dec_valid`` high move a history, so mark,
training and preamble decisions take part in ŝ and V exactly like codeword
bits. This keeps the first and last bits of a codeword as good as the middle
ones.

Example
~~~~~~~

Take A = 40 and g = (1, 0.8, 0.2), so T = (40, 32, 8), and a tribit (MASK =
0x07). On the pattern +−+ (SIGN = 0x05) the flips e' are (−2, 2, −2), Δs is
(−80, 16, −32, −48, −16) and E = 10,240 / 64 = 160. On +++ (SIGN = 0x07) Δs
is (−80, −144, −160, −80, −16) and E = 59,392 / 64 = 928. The ratio is the
factor of 5.8 between the two sign patterns. Without noise a decided +++ where
−−− was written has w = Δs, so −Σσ·V/16 = 2·928 and the metric is 928.

The case of the design chapter, target (1, 0, −1), is too small for this
scaling at A = 1 (E = 8 / 64 floors to 0). At A = 32, the amplitude the
detector is scaled for, T = (32, 0, −32) and the same single error has
E = 8,192 / 64 = 128 and scores 128 without noise.

Event placement
~~~~~~~~~~~~~~~

V_j needs w_j+2, so the windows that end on decision j are scored when
decision j + 2 arrives. An event placed on decision j counts only when every
condition holds:

* EN is set and MASK has an odd number of ones.
* Decision j is a codeword bit and its bit position is at least the index of
  the highest one in MASK, so that every flip lies in the same codeword.
* Each flipped decision equals its sign bit.

Masks should therefore have bit 0 set, because an event whose newest flip is
n places before the window end cannot flip the last n bits of a codeword.

Best event and correction
~~~~~~~~~~~~~~~~~~~~~~~~~

Among the events placed on one decision, the highest metric wins and the
lower event index wins a tie. Along the codeword, a later placement replaces
the kept one only with a strictly higher metric. The kept event is cleared by
the first placement at bit position 0. After the placement on bit 63 the
codeword is closed:

* Framing's parity PAR_OK or PAR_NONE is kept, and nothing changes.
* With PAR_FAIL, when a kept event exists and its metric is greater than
  −THRESH, its flipped decisions get the inverted bit and reliability REL, and
  the parity becomes PAR_CORRECTED.
* Otherwise the parity stays PAR_FAIL.

A codeword any of whose 64 decisions carries ERASE or FREEZE is never
corrected. When its parity fails it leaves as PAR_FAIL with its bits
unchanged, which marks it uncorrected, and it raises PARITY_FAIL without
CORRECTED. An erased decision comes from a saturated, asperity or dropout
sample, and a frozen one from a track whose loops have stopped following the
signal, so the residuals around it say nothing reliable about the written
bits. The event that they favour would be a guess, and a wrong flip turns a
detected error into a silent one. The host's decoder does better with the
erasure flags and a codeword that is known to fail. Flags of decisions
outside the codeword (preamble, marks, training) and the SLIP and PRE flags
do not count, so the unit reads ``frm_dec_flags``, which leaves out the flags
that framing carries into bit 0 of the codeword after a mark. For example, a codeword whose bit 50 carries ERASE and whose
single error sits at bit 20 leaves with PAR_FAIL and the error in place.

THRESH is a cost because the detector has already chosen the more likely
path under nearly the same metric, so the event of a real error usually
scores a little below zero. In the first sector of the top-level test
``ppp_correct_l1`` (Euclidean detector, 80 Mb/s) the kept events of failing
codewords scored between −29 and +1. THRESH = 0 corrects only events that
gain, and a larger value trades miscorrections for corrections.

Only the bit and the reliability of flipped decisions change. The flags,
positions, row and segment flags leave as framing gave them.

Delay
-----

The parity of a codeword is known with bit 63, and the last placements of a
codeword are scored two decisions after it. Every decision is therefore held
for D = 68 of the track's own decisions: the word of decision k leaves the
unit with the arrival of decision k + 68, in the track's slot, four cycles
after that decision entered. Bit 0 of a codeword thus leaves after its
correction is known, which takes 66 decisions, and the two spare decisions
cover the correlator's pipeline. Nothing leaves in a slot that brings no
decision of the track, so the delay is fixed in the track's own bits at every
bit rate, like the detector's release.

The words are kept in a 1R1W RAM of 32 words of 64 bits per track, four
16-bit records to a word. A record holds the codeword flag, bit position,
flags, reliability and bit. Row, segment flags and parity are needed only with
bit 63 and are kept per codeword in two entries per track. The RAM holds 128
decisions of a track, more than the 68 the delay needs plus the three records
waiting for a full word.

For the first 68 decisions after a track is enabled nothing leaves.
``ppp_active`` is high from a track's first codeword bit until two frames
after its last codeword bit has left, so the output scheduler keeps waiting
for the held segments. The track's decisions must go on for 68 bits after its
last codeword, which the postamble gives. A disabled track drops whatever it
holds.

Events
------

Both events are raised with the output word of bit 63 of a codeword.

============== ========================================================
Event          Raised when
============== ========================================================
PARITY_FAIL    Framing's parity was PAR_FAIL, corrected or not
CORRECTED      The codeword leaves as PAR_CORRECTED
============== ========================================================

While the unit is enabled these two replace framing's PARITY_FAIL, and the
count of uncorrected codewords is the difference of the two counters.

Resources
---------

Per cycle the unit forms three 8 × 11 products for V, eight masked sums of
eight Q values, eight subtractions and a seven-way comparison. The energies
come from one serial engine with one squarer that visits every track, event
and q in turn, so a change of the list or a target reaches the whole table
within 4 × 8 × 10 = 320 cycles plus its pipeline. A new energy waits in a
pending register until its track's slot comes round, and then enters the
correlator's ring of energies. The cell budget is shared with framing (10,000
per lane).
