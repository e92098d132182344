Framing
=======

The framing unit (``rft_frm``) finds each track's sector in the detector's
decisions and cuts the data part into codewords. It searches the sync mark in a
window after the track is armed, counts the training burst, numbers the
codewords as rows, checks the resync marks and the parity of every codeword,
and recovers from a missed mark, a cycle slip or a loss of sync. Its output is
the detector's word stream reduced to codeword bits, each tagged with its row
and its bit position, which the segment buffer packs into segments. One
datapath serves all tracks of the lane. Each track's framing state sits in a
ring of four registers that advances with the words, so a track's row count
depends only on its own decisions.

Ports
-----

========================= ==== ========== =============================================
Port                      Dir  Width      Description
========================= ==== ========== =============================================
``sova_valid``            in   1          Word carries a decision
``sova_track``            in   2          Slot of the word
``sova_bit``              in   1          Hard decision
``sova_rel``              in   4          Reliability of the decision
``sova_y``                in   8          Equalized sample
``sova_flags``            in   4          ERASE, FREEZE, SLIP, PRE
``lregs_trk_ctrl``        in   32·TPL     TRK_CTRL per track (ENABLE)
``lregs_sync_pattern``    in   32·TPL     SYNC_PATTERN per track
``lregs_sync_cfg``        in   32·TPL     SYNC_CFG per track
``lregs_resync_pattern``  in   32·TPL     RESYNC_PATTERN per track
``lregs_resync_cfg``      in   32·TPL     RESYNC_CFG per track
``lregs_sector_cfg``      in   32·TPL     SECTOR_CFG per track
``lregs_sector_cfg2``     in   32·TPL     SECTOR_CFG2 per track
``lregs_sector_arm``      in   TPL        One-cycle SECTOR_ARM pulse per track
``lregs_pre_cfg``         in   32·TPL     PRE_CFG per track, only QUAL_EN is read
``pqual_miss``            in   TPL        Tone search window closed, one pulse per close
``frm_dec_valid``         out  1          Word carries a decision of any kind
``frm_y``                 out  8          Equalized sample of the decision
``frm_train``             out  1          Training decision at a found position
``frm_train_bit``         out  1          Known training bit (1 for +1)
``frm_hold``              out  1          Training decision at a flywheeled position
``frm_valid``             out  1          Word carries a codeword bit
``frm_track``             out  2          Slot of the word, also when invalid
``frm_bit``               out  1          Hard decision
``frm_rel``               out  4          Reliability
``frm_flags``             out  4          Flags of the decision, with carried flags
``frm_dec_flags``         out  4          Flags of the decision alone
``frm_bitpos``            out  6          Position of the bit in its codeword
``frm_row``               out  12         Row of the codeword
``frm_seg_flags``         out  3          {UNSYNC, RESYNC, SYNC} of the codeword
``frm_parity``            out  2          Parity status, on the word with bit 63
``frm_pos``               out  18·TPL     Position per track, {row, bit}
``frm_pos_found``         out  TPL        Position comes from a found mark
``frm_active``            out  TPL        Track is in a sector and takes part in rows
``frm_event``             out  16         One bit per event code, for one cycle
``frm_event_track``       out  2          Slot the events belong to
``frm_status``            out  32·TPL     TRK_STATUS bits 1 to 4 and 27:16 per track
========================= ==== ========== =============================================

TPL is ``TRACKS_PER_LANE``. Every output is a register, and every output is
zero while the unit is in reset. Every valid decision leaves as a word with
``frm_dec_valid`` set, whatever the track's mode, so the statistics engine and
the post-processor see the whole decision stream. ``frm_bit``, ``frm_y``,
``frm_flags`` and ``frm_dec_flags`` belong to every such word, and ``frm_train``, ``frm_train_bit``
and ``frm_hold`` are zero outside the training burst. ``frm_rel``,
``frm_bitpos``, ``frm_row``, ``frm_seg_flags`` and ``frm_parity`` are zero when
``frm_valid`` is low, and all fields are zero when ``frm_dec_valid`` is
low.

Timing
~~~~~~

The unit is a three-stage pipeline. A decision that leaves the detector in
cycle t comes out as a framing word in cycle t + 3, in the same slot, so the
framing output is slot-locked like the detector's. The first stage shifts the
decision into the track's 32-bit history and forms the masked difference to
the pattern, the second counts the differing bits and prepares the position
tests, and the third decides and updates the track's state. A track's next
decision arrives one frame later, after its state has been written back. The
third stage's next-state logic is the module ``rft_frm_track``, and the
constants that both share sit in ``rft_frm.vh``.

Sector format
-------------

A sector on tape is laid out as follows. The writer and the reader use the
same layout registers.

=============== ====================== =============================================
Field           Length in bits         Register
=============== ====================== =============================================
Preamble        any                    not searched by this unit
Sync mark       LEN_S, 1 to 32         SYNC_PATTERN, SYNC_CFG.LEN
Training burst  TRAIN_LEN, 0 to 4095   SECTOR_CFG bits 27:16
Codeword 0      64
Codeword 1      64
...
Resync mark     LEN_R, 1 to 32         RESYNC_PATTERN, RESYNC_CFG.LEN
Codeword M      64
...
Postamble       any                    not searched by this unit
=============== ====================== =============================================

Framing uses SECTOR_CFG, SECTOR_CFG2 and the mark registers as they stand
in every slot of the track, so software must change them only between
sectors, before it arms the track.

The sector holds NUM_CW codewords (SECTOR_CFG bits 11:0). A codeword is 63
payload bits followed by one bit that makes the parity of all 64 bits even.
Codeword r is row r, so rows count from 0 to NUM_CW − 1 in every sector. With
M = RESYNC_CFG.M not zero, a resync mark stands in front of every codeword
whose row is a positive multiple of M. No mark follows the last codeword. With
M = 0 the sector has no resync marks.

As an example, with LEN_S = 32, TRAIN_LEN = 0, NUM_CW = 6, M = 2 and LEN_R =
16, the first decision after the sync mark is bit 0 of row 0, rows 0 and 1
follow back to back, then come 16 mark bits, rows 2 and 3, 16 mark bits, and
rows 4 and 5.

A mark of length LEN matches at a decision when the last LEN decisions, this
one included and oldest first, differ from PATTERN[LEN−1] down to PATTERN[0] in
at most TOL places. The decision at which a mark matches is its last bit. A
LEN field of 0 reads as 32, and a field above 32 is taken as 32.

Only valid words are decisions. Words with ``sova_valid`` low do not move any
counter or position below, and their flags are ignored.

Track state
-----------

A track is in one of six modes.

========= ==================================================================
Mode      Meaning
========= ==================================================================
IDLE      Disabled, or the previous sector has ended
SEARCH    Armed, searching the sync mark
TRAIN     Inside the training burst
DATA      Inside a codeword
MARK      Inside the field of an expected resync mark
TAIL      The last codeword is done, and the track still reports itself
          active for two more frames
========= ==================================================================

Next to the mode, a track keeps its position, a found flag, a loss-of-sync
flag and a few counters. The found flag says that the track's position comes
from a found sync or resync mark. A track in TRAIN, DATA, MARK or TAIL has a
position. When found is low there, the position is flywheeled and the track is
unsynchronized.

Arming
~~~~~~

A SECTOR_ARM pulse, or a rising TRK_CTRL.ENABLE, arms the track. The unit
latches the pulse and applies it in the track's next slot at the third stage,
which is the first slot in which a pulse that arrived at least one cycle
earlier can act. The decision in that slot, if any, is dropped, and the
decisions of later slots are the decisions after arming. Arming puts the track
in SEARCH, clears its found and loss-of-sync flags, its counters and its
carried flags, and abandons any codeword in progress. While ENABLE is low the
track stays in IDLE with every flag clear.

Sync search
~~~~~~~~~~~

In SEARCH the unit counts the decisions after arming, n = 1, 2, and so on,
and tests every decision against SYNC_PATTERN with SYNC_CFG.LEN and
SYNC_CFG.TOL. A match counts only when the mark lies wholly after arming and
after the last slip (see below). The first counting match finds the sync mark.
The track raises SYNC_FOUND, sets found and leaves SEARCH.

The preamble qualifier marks the end of the preamble by setting FLAG_PRE on
one decision of the sector, the fifth after the last preamble bit (mark bit
4), as its chapter describes. That holds exactly for every sync mark whose
first four bits differ from the continued 1100 pattern in at least one
place. A decision with FLAG_PRE in SEARCH restarts the search at n = 5, so
that n counts from the preamble end as if the last preamble bit had been
n = 0, and a mark must begin after that bit, that is, a match at decision n
counts only when n ≥ LEN_S. The mark bits that arrived before the FLAG_PRE
decision stay in the comparison, so the sync mark is still found when it
follows the preamble directly. Without a FLAG_PRE (qualifier disabled) the
count runs from arming as before. A match that completes before the
preamble end still counts, so the qualifier only moves the window when the
mark was not found earlier.

For example, with a 32-bit sync mark right after the preamble, FLAG_PRE
falls on mark bit 4, which becomes n = 5, and mark bit 31 is n = 32 = LEN_S,
where the match counts. The FLAG_PRE decision also sets the counter of
decisions since the last slip (see Cycle slips) to 5, or to 0 when the same
decision carries FLAG_SLIP.

SYNC_CFG.WINDOW limits the search to the first WINDOW decisions counted as
above, and 0 means no limit. While the track's PRE_CFG.QUAL_EN is high the
window only counts from FLAG_PRE, because the preamble alone is longer than
any useful window: arming with QUAL_EN high sets a wait bit of the track,
the FLAG_PRE decision clears it, and the window cannot close while it is
set. A track whose qualifier never finds its tone therefore stays in SEARCH
until it is armed again, and the qualifier's own window (PRE_SEARCH) reports
it. Each ``pqual_miss`` of a track waits in a pending bit for the track's next
slot at the third stage and leaves there as SYNC_MISS, while the track goes
on searching. A word that raises SYNC_FOUND or SYNC_MISS itself keeps the
pending bit for one more frame, so the code leaves this unit at most once per
frame and no miss is merged, and a track that is disabled meanwhile drops
it. QUAL_EN is read in the slot in which the arming
takes effect. When decision n = WINDOW does not match, the
track raises SYNC_MISS and leaves SEARCH with found low. It then flywheels
from the end of the window, which means that it takes decision WINDOW as the
last bit of the sync mark. With FLAG_PRE, WINDOW = LEN_S places the flywheel
exactly where a sync mark that follows the preamble directly would end.
Without it, a track that is armed a known number of bits before its sync mark
lands on the right position when WINDOW is set to the number of decisions from
arming to the mark's last bit.

A mark is found only when at most TOL of its decisions are wrong, so the
tolerance must suit the raw error rate of the channel. Most error events of
the detector flip two decisions two bits apart, and they fall in the
alternating stretches of a mark (the 1010 of 0xB4D28E5A), so each event takes
two of the tolerance. A larger TOL costs false matches: the chance per
searched position is the number of LEN-bit words within TOL of the pattern
divided by 2^LEN, for a 32-bit mark 1.2·10^−7 at a tolerance of 2 and
9.7·10^−6 at 4. Where parity fails often, a 32-bit mark with TOL 2 is
missed now and then. In ``make test TESTS=ppp_erase_l1_s2`` (10 codes of
noise at 80 Mb/s with asperities) 4.2 to 4.9% of the decisions per track are
wrong and up to two of them fall in a mark. Such a channel needs the
flywheel. When software knows the number of decisions from arming to the
mark's last bit, it sets WINDOW to that number, and a missed mark still
gives the track its position, with SYNC_MISS and unsynchronized rows. The
``ppp_erase`` tests read their tracks this way.

Either way, the next decision is bit 0 of the training burst, or bit 0 of row
0 when TRAIN_LEN is 0. When NUM_CW is 0 the track goes from the end of the
training burst straight to TAIL.

Training burst and codewords
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TRAIN counts TRAIN_LEN decisions and produces no output. In DATA every
decision is a codeword bit and leaves the unit as a valid word with its row
and bit position. After bit 63 the track moves on to the next row. The row
after the last one ends the sector, and the track goes to TAIL. A row that is
a positive multiple of M starts with MARK, which counts LEN_R decisions with
no output before bit 0 of that row, unless the mark was found early (see
below). During MARK the track's row already holds the row that follows the
mark.

TAIL lasts two slots of the track, counted with or without decisions, and
then the track goes to IDLE. It keeps ``frm_active`` high until the segment
buffer counts the last segment, so the output scheduler never mistakes the end
of a sector for a missing segment.

Resync marks
~~~~~~~~~~~~

Let e be the flywheel position of a resync mark's last bit, that is the
position that the track expects from its own count. The mark is searched at
every decision whose position p lies in the window e − W ≤ p ≤ e + W. The
half-width W is RESYNC_CFG.WINDOW while the track is found, and 31 while it is
unsynchronized. Values of WINDOW above 31 act as 31. The windows of two marks
never overlap, because a codeword is 64 bits long.

The search of a window ends at the first counting match of RESYNC_PATTERN
with RESYNC_CFG.LEN and RESYNC_CFG.TOL. The track raises RESYNC_FOUND, sets
found, clears the loss-of-sync flag and the miss count, and realigns. The
decision after the match is bit 0 of the row that follows the mark, whatever
the flywheel said.

* A match at p ≤ e − LEN_R lies inside the codeword in front of the mark. That
  codeword is abandoned and produces no segment.
* A match with e − LEN_R < p ≤ e lies inside the mark field, and the next row
  starts early or on time.
* A match at p > e lies inside the row that follows the mark. Its first bits
  have already left the unit as flywheeled bits, and the row restarts at bit 0.
  The segment buffer drops the partial codeword.

The decision at which the mark matches never leaves the unit as a codeword
bit. The row after a found mark carries RESYNC when the track was
unsynchronized before the match or when p ≠ e. A match exactly at p = e in a
found track only raises the event.

Note that the first match wins, so a wide window also takes false matches in
the data next to the mark. The chance per searched position is the number of
LEN_R-bit words within TOL of the pattern divided by 2^LEN_R. Over a window of
63 positions this is about 10^−4 with a 32-bit mark and a tolerance of 3,
but 1.6% with a 16-bit mark and a tolerance of 1, and a false match misaligns
the track until the following marks are missed. Short marks should therefore
be used with a tolerance of 0, which gives about 0.1% for 16 bits.

When no decision in the window matches, the track raises RESYNC_MISS at
p = e + W and keeps its flywheel position. The row after the mark started at
e + 1 and is not restarted. A found track stays found after a miss. Misses
are counted, and a found mark resets the count. The miss that makes the count
equal to N = SECTOR_CFG2.N also raises LOSS_OF_SYNC, sets the loss-of-sync
flag and clears found. N = 0 never declares a loss of sync. Later misses
raise RESYNC_MISS only.

While the loss-of-sync flag is set the track keeps flywheeling and searches a
wider window. The search of the next mark opens right after the late half of
the window of the previous mark (e + 32) and covers every decision of the
rows of the group in front of the next mark, then the mark field and the late
half as usual. A match in the rows in front of the mark realigns the track to
the row after that mark, so the rows between the match and the mark are
abandoned. When no mark follows the group (the last rows of a sector), those
rows are not searched. The flag and the wider window stay until a resync mark
is found, and each declared loss of sync raises LOSS_OF_SYNC once. With M = 1
the window grows by LEN_R positions, and with M = 4 it covers almost three
whole rows more.

Cycle slips
~~~~~~~~~~~

A decision with FLAG_SLIP clears found at once when the track has a position,
so that decision's codeword and every later one are unsynchronized until a
resync mark realigns the track. A mark counts only when every one of its bits
comes after the slip-flagged decision, which is checked with a counter of the
decisions since the last slip or arming. A match is counted only when that
counter is at least the mark's LEN, and the slip-flagged decision sets the
counter to zero. A mark that began before the slip, even one that ends after
it, therefore never cancels the slip. In SEARCH a slip only resets the counter.

Clearing found widens the window to 31, also the window of a mark whose
search has already ended. Such a window stays closed until the decisions
leave the widest window (e ± 31), so every mark raises RESYNC_FOUND or
RESYNC_MISS at most once. For example, a found track with WINDOW = 4 that
slips at bit 20 of the row after a found mark raises no RESYNC_MISS at bit 31
of that row.

Codeword output
---------------

A DATA decision that does not complete a mark leaves the unit as a valid word.

``frm_bitpos`` and ``frm_row``
   The bit's position in its codeword and the codeword's row. Within a track,
   bit positions go up by one from word to word, except that a realignment
   starts a new codeword at 0. A word with bit position 0 always starts a new
   codeword.

``frm_flags``
   The decision's flags ORed with the carried flags. Flags of decisions that
   produce no word (training, mark bits, a matching decision) are carried
   into the track's next word. The carried flags are cleared when the track
   is armed and when it leaves SEARCH, so the preamble and the sync mark never
   leak into row 0.

``frm_dec_flags``
   The decision's own flags, without carried flags. They equal ``frm_flags``
   on every word that is not a codeword bit. The post-processor takes them,
   because a flag carried from a mark must not count against the codeword
   after it.

``frm_seg_flags``
   {UNSYNC, RESYNC, SYNC}. SYNC is the found flag after the decision and
   UNSYNC its complement. RESYNC is set on every word of the row after a
   realigning mark. The segment buffer samples all three on the word with bit
   position 63.

``frm_parity``
   On the word with bit position 63, PAR_OK when the 64 bits of the codeword
   have even parity and PAR_FAIL otherwise, and PAR_NONE when UNSYNC is set.
   A PAR_FAIL raises PARITY_FAIL. On other words the field is PAR_NONE.

The post-processor (:doc:`ppp`) sits between this unit and the segment buffer.
While it is enabled it holds every codeword for 68 decisions and raises
PARITY_FAIL itself, and the lane masks this unit's PARITY_FAIL. Its
``ppp_active`` keeps a track in the rows while codeword bits are held, so the
TAIL length below need not cover that delay.

Training burst
~~~~~~~~~~~~~~

Every decision in TRAIN leaves with ``frm_train_bit`` set to the known
training bit, the output of the LFSR x^7 + x^6 + 1 started from all ones at
the burst's first decision (out = lfsr[6], then lfsr = {lfsr[5:0], lfsr[6] ^
lfsr[5]}), which the writer emits too. ``frm_train`` is set when the track's
position comes from a found sync mark, and ``frm_hold`` when it is
flywheeled, including every decision after a slip inside the burst. The
statistics engine learns from the first and holds its adaptation on the
second, because one bit of offset would teach every context the wrong bits.

Per-track outputs
-----------------

``frm_pos`` holds {row, bit}, the row and the bit position of the track's next
codeword bit. It is {0, 0} during TRAIN, {r, 0} during the MARK in front of
row r, and {r + 1, 0} after bit 63 of row r. As a bit count, a position is
64·row + bit. ``frm_pos_found`` is the found flag, and ``frm_active`` is high
in TRAIN, DATA, MARK and TAIL. ``frm_status`` holds the TRK_STATUS fields of
the track.

======= ============== ================================================
Bits    Field          Value
======= ============== ================================================
1       POS_FOUND      Active and found
2       FLYWHEEL       Active and not found
3       LOSS_OF_SYNC   Loss-of-sync flag
4       IN_SECTOR      ``frm_active``
27:16   ROW            Row of ``frm_pos``
======= ============== ================================================

The other bits are zero. All per-track outputs change in the cycle in which
the track's word leaves the unit.

Events
------

The unit raises SYNC_FOUND, SYNC_MISS, RESYNC_FOUND, RESYNC_MISS,
LOSS_OF_SYNC and PARITY_FAIL in ``frm_event`` together with the word of the
decision that caused them, with ``frm_event_track`` set to that word's slot.
A SYNC_MISS of the qualifier's search window rides on any word of its track
(see Sync search).
Several events of one decision are raised together. The timing recovery
counts the slips themselves.
