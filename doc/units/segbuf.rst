Segment buffer
==============

The segment buffer (``rft_segbuf``) packs each track's codeword bits into
segments and keeps them until the output scheduler has sent them. A segment
is one codeword of one track, stored as five 64-bit beats. Each track owns a
ring of six segments, and the rings of all tracks of a lane share one
one-read, one-write RAM. The write side is slot-locked and follows the framing
words. The read side is driven by the scheduler at the top, which reads the
oldest segment of a track beat by beat and then frees it.

Ports
-----

======================= ==== ========== ==============================================
Port                    Dir  Width      Description
======================= ==== ========== ==============================================
``frm_valid``           in   1          Word carries a codeword bit
``frm_track``           in   2          Slot of the word
``frm_bit``             in   1          Hard decision
``frm_rel``             in   4          Reliability
``frm_flags``           in   3          ERASE, FREEZE, SLIP
``frm_bitpos``          in   6          Bit position in the codeword
``frm_row``             in   12         Row of the codeword
``frm_seg_flags``       in   3          {UNSYNC, RESYNC, SYNC}
``frm_parity``          in   2          Parity status, on bit 63
``seg_rd_req``          in   1          Read one beat of a track's oldest segment
``seg_rd_track``        in   2          Slot of the track to read
``seg_rd_beat``         in   3          Beat to read, 0 to 4
``seg_rd_data``         out  64         Beat data, two cycles after the request
``seg_pop``             in   1          Free a track's oldest segment
``seg_pop_track``       in   2          Slot of the track to pop
``seg_count``           out  3·TPL      Complete segments per track, 0 to 6
``seg_head_row``        out  12·TPL     Row of each track's oldest segment
``seg_head_meta``       out  9·TPL      Side information of the oldest segment
======================= ==== ========== ==============================================

TPL is ``TRACKS_PER_LANE``. ``seg_head_row`` and ``seg_head_meta`` are only
meaningful while the track's ``seg_count`` is above zero. Every output is zero
while the unit is in reset, and every ring is then empty.

Segment layout
--------------

Beat 0 holds the 64 hard bits, bit i of the codeword in bit i. Beat k, for k
from 1 to 4, holds the reliabilities of bits 16(k − 1) to 16(k − 1) + 15, bit
i of that range in bits 4i + 3 to 4i. This is also the layout of the output
stream.

``seg_head_meta`` packs the segment's side information as follows.

====== ========== =========================================================
Bits   Field      Value
====== ========== =========================================================
8      UNSYNC     ``frm_seg_flags`` UNSYNC on bit 63
7      RESYNC     ``frm_seg_flags`` RESYNC on bit 63
6      SYNC       ``frm_seg_flags`` SYNC on bit 63
5:4    PARITY     ``frm_parity`` on bit 63
3:0    ERASE      Bit q set when a word of bits 16q to 16q + 15 has ERASE,
                  all four set when UNSYNC is set
====== ========== =========================================================

``seg_head_row`` is ``frm_row`` of the segment's words.

Writing segments
----------------

Per track the unit keeps a 64-bit shift register of hard bits, a 60-bit shift
register of the last 15 reliabilities and an erase bit per quarter. These sit
in rings of four registers that advance with the words, like the state of the
slot-locked units. A word with bit position 0 starts a new segment, and any
partial segment of the track is then dropped. This is how a realignment in
the framing unit discards a restarted or abandoned codeword.

The RAM has one write port, and a track can complete two beats with one word.
We resolve this without a queue. On the words with bit positions 15, 31, 47
and 63 the unit writes beats 1, 2, 3 and 4 in the word's own cycle. Beat 0 is
written in the track's next slot, four cycles later, from the hard-bit
register, which still holds the finished codeword. The word of that slot is
either invalid or has bit position 0, and it shifts in after the write.
No word of the next slot completes a beat, so one write per cycle always
suffices, whatever the other tracks do. The write of beat 0 also commits the
segment. A segment whose last word reaches the unit in cycle c is counted in
``seg_count`` from cycle c + 5, and its row and side information are then
visible at the head when it is the oldest.

Ring addresses
~~~~~~~~~~~~~~

The beat b of ring slot s of track t sits at RAM address 30t + 5s + b. A
lane of four tracks uses 120 of the 128 words of one fakeregfile macro
(``rft_ram_1r1w`` with 120 × 64 and FORCE_MACRO set, so that lanes of fewer
tracks also use the macro). Each ring has a write slot, a read slot and a
count. A commit advances the write slot and a pop advances the read slot.

Full ring
~~~~~~~~~

The output scheduler discards rows long before a ring can overflow. As a
safety net, a segment that still finds its track's ring full when its first
beat is written is refused as a whole. None of its beats are written, the
write slot and the count do not move, and no unread segment is ever
overwritten. The refused row is then missing from the track's ring, and the
scheduler sends it as a TIMEOUT segment. The bound checker asserts that no segment is
ever refused in the block, because the scheduler frees a full ring before the
next codeword needs room.

Reading segments
----------------

A request with ``seg_rd_req`` reads beat ``seg_rd_beat`` of the oldest
segment of track ``seg_rd_track``, and ``seg_rd_data`` holds that beat in the
second cycle after the request. One request per cycle is taken, and requests
can follow back to back. A request for an empty ring returns an undefined
word, and a request for a beat above 4 or a slot at or above
``TRACKS_PER_LANE`` does not read the RAM. The scheduler makes neither.

A ``seg_pop`` frees the oldest segment of track ``seg_pop_track``. The count
and the head outputs change from the next cycle on. A read in the same cycle
as the pop still reads the segment being freed, so the scheduler pops a
segment together with the read of its beat 4. A pop of an empty ring is
ignored. Reads and pops use the read slot only, and the write side uses the
write slot only, so the two sides never meet on one RAM word.

A ring is strictly first in, first out. Segments leave in the order in which
they were committed, and only the oldest can leave. The scheduler relies on
this when a track starts a new sector while segments of its old one still
wait. It counts the segments in the ring at that moment, and the old sector's
segments are then exactly that many at the head (:doc:`out`, Row base), so
the segments carry no sector tag of their own.
