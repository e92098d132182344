Write formatter
===============

The write formatter (``rft_wfmt``) turns each track's write data stream into
the channel bits of a sector and sends them to the writer driver. It writes
the same sector layout that the framing unit reads, inserts the parity bit of
every codeword, and picks a precompensation code for every bit cell. One
formatter serves the tracks of a lane. It is slot-locked: each track's state
sits in a ring of four registers, the track is served once per frame in its
own slot, and it emits at most one bit cell per frame.

Ports
-----

======================== ==== ========== ==============================================
Port                     Dir  Width      Description
======================== ==== ========== ==============================================
``wr_tdata``             in   8·TPL      Write data byte per track
``wr_tvalid``            in   TPL        AXI4-Stream valid per track
``wr_tready``            out  TPL        AXI4-Stream ready per track
``wr_tlast``             in   TPL        Last byte of a sector's data
``lregs_trk_ctrl``       in   32·TPL     TRK_CTRL per track (WRITE_EN)
``lregs_sector_arm``     in   TPL        One-cycle SECTOR_ARM pulse per track
``lregs_sync_pattern``   in   32·TPL     SYNC_PATTERN per track
``lregs_sync_cfg``       in   32·TPL     SYNC_CFG per track (LEN)
``lregs_resync_pattern`` in   32·TPL     RESYNC_PATTERN per track
``lregs_resync_cfg``     in   32·TPL     RESYNC_CFG per track (LEN, M)
``lregs_sector_cfg``     in   32·TPL     SECTOR_CFG per track
``lregs_wr_cfg``         in   32·TPL     WR_CFG per track
``lregs_wr_period``      in   32·TPL     WR_PERIOD per track
``wb_strobe``            out  1          Bit-cell strobe
``wb_track``             out  2          Slot of the bus cycle, also without a strobe
``wb_nrz``               out  1          NRZ bit of the cell
``wb_precomp``           out  3          Precompensation code of the cell
``wb_gate``              out  TPL        Write gate per track
``wfmt_event``           out  16         One bit per event code (UNDERRUN only)
``wfmt_event_track``     out  2          Slot the event belongs to
======================== ==== ========== ==============================================

TPL is ``TRACKS_PER_LANE``. Every output is a register, except that
``wr_tready`` is also gated with the current TRK_CTRL.WRITE_EN. While the
unit is in reset every output is low.

Sector format
-------------

The bits of a sector are written in this order, each field oldest bit first.

=============== ========================== ==========================================
Field           Length in bits             Content
=============== ========================== ==========================================
Preamble        4·PRE_LEN                  Tone, bit n is PRE_WORD[3 − (n mod 4)]
Sync mark       LEN_S                      SYNC_PATTERN[LEN_S − 1] down to [0]
Training burst  TRAIN_LEN                  The shared LFSR sequence
Codeword r      64                         63 payload bits, then the parity bit
Resync mark     LEN_R                      RESYNC_PATTERN[LEN_R − 1] down to [0],
                                           in front of codeword r when M ≠ 0, r > 0
                                           and r is a multiple of M
Postamble       4·POST_LEN                 Tone, bit n is PRE_WORD[3 − (n mod 4)]
=============== ========================== ==========================================

PRE_LEN and POST_LEN come from WR_CFG, LEN_S from SYNC_CFG.LEN, LEN_R and M
from RESYNC_CFG, and TRAIN_LEN and NUM_CW (the number of codewords r = 0 to
NUM_CW − 1) from SECTOR_CFG. The read side's PRE_CFG is not used by the
writer. A LEN field of 0 reads as 32, and a value above 32 is taken as 32, as
in the framing unit. With PRE_WORD = ``4'b1100`` both tones read 1, 1, 0, 0,
1, 1, 0, 0 and so on. Any field of length zero is skipped. A sector with
NUM_CW = 0 has no codewords and no resync marks.

The training burst is the sequence of ``TRAIN_LFSR_*`` in ``rft_defs.vh``. The
register starts at all ones for every sector, and each bit is
``out = lfsr[6]`` followed by ``lfsr = {lfsr[5:0], lfsr[6] ^ lfsr[5]}``.

Bits 0 to 62 of a codeword are payload, and bit 63 is chosen so that the
parity of all 64 bits is even. Codeword bit 0 is written first, which is the
bit that the read side puts in bit 0 of the segment's hard-decision beat.

The sector therefore holds

N = 4·PRE_LEN + LEN_S + TRAIN_LEN + 64·NUM_CW + LEN_R·R + 4·POST_LEN

bit cells, where R = ⌊(NUM_CW − 1)/M⌋ when M and NUM_CW are not zero and
R = 0 otherwise. For example, PRE_LEN = 64, LEN_S = 32, TRAIN_LEN = 0,
NUM_CW = 6, M = 2, LEN_R = 16 and POST_LEN = 40 give 256 preamble bits,
the sync mark, rows 0 and 1, a resync mark, rows 2 and 3, a resync mark,
rows 4 and 5 and a 160-bit postamble, in all 256 + 32 + 384 + 32 + 160 = 864
cells.

The formatter reads the layout registers when it enters a field, so they must
not be changed while a sector is written.

Payload bits
~~~~~~~~~~~~

The payload is the track's byte stream read as a bit stream, least
significant bit first: stream bit i is bit (i mod 8) of byte ⌊i/8⌋. Codeword
bits 0 to 62 take the next 63 stream bits in order, so codewords do not start
on byte boundaries. As an example, codeword 0 holds bytes 0 to 6 and bits 0 to
6 of byte 7, and codeword 1 starts with bit 7 of byte 7.

The host sends ⌈63·NUM_CW/8⌉ bytes for a sector, with TLAST on the last one.
The unused high bits of the last byte are dropped. A byte with TLAST ends the
sector's data early if it is not the last one, and a last byte without TLAST
is flagged (see below).

Bit-cell timing
---------------

Each track has a numerically controlled oscillator at its write bit rate.
WR_PERIOD holds the bit period in frames (one frame is four clock cycles,
12 ns) as an unsigned number with 21 fractional bits, in the format of
TRK_BIT_PERIOD, of which bits 7:0 are not stored. A value below 1.0
(0x200000) acts as 1.0, so a track never gets more than one bit cell per
frame. The write rates of 20 to 80 Mb/s need periods from 4.167 (0x855500)
down to 1.042 (0x215500). The 13 fractional bits that remain set the rate to
within 1.2·10^−4 of a frame per bit, far closer than the tape speed.

The track's accumulator ``acc`` is cleared at the start of a sector. In every
later frame of the sector, in the track's slot, the formatter computes
``sum = acc + 0x200000``. When ``sum`` ≥ P (P is WR_PERIOD with bits 7:0
cleared, after the clamp) the frame has a tick and ``acc = sum − P``,
otherwise ``acc = sum``. The hardware keeps ``acc`` without its eight zero
low bits. Counting
the start frame as frame 0, tick n therefore falls in frame

f(n) = ⌈(n + 1)·P / 2^21⌉.

At tick n the formatter chooses bit n of the sector, and at tick n + 1 it
sends cell n on the writer bus. The one tick of delay gives the
precompensation its look-ahead. Tick N sends the last cell, and at tick N + 1
the write gate falls and the track goes idle.

Writer bus
----------

The writer bus is slot-locked like the ADC input. In cycle t it carries
``wb_track`` = t mod 4, where cycle 0 is the first cycle after reset, and a
strobe in that cycle belongs to that slot. Frame f of a track is the bus cycle
of the track's slot that is 4·f cycles after the bus cycle of its frame 0.
A strobe carries one bit cell: ``wb_nrz`` is the NRZ bit (1 for positive
write current) and ``wb_precomp`` its precompensation code. Both are zero in
a cycle without a strobe. Slots at or above ``TRACKS_PER_LANE`` never strobe.

``wb_gate`` of a track rises in the bus cycle of the strobe of cell 0 and
falls in the bus cycle of tick N + 1. It is therefore high for N bit periods,
give or take one frame of rounding at either end. A write gate never rises
without a strobe in the same cycle.

Precompensation
~~~~~~~~~~~~~~~

Write x(n) for the NRZ bit of cell n, and take x(−1) = x(−2) = 0 and
x(N) = x(N − 1), so that the write current rests at 0 before a sector and
the last cell has no transition after it. Cell n has a transition when
t(n) = x(n) XOR x(n − 1) is 1. The code of a cell without a transition is 0.
A cell with a transition takes its code from a four-entry table in WR_CFG,
indexed by the transitions of the two neighbouring cells:

=============== =============== ==================
t(n − 1)        t(n + 1)        Code
=============== =============== ==================
0               0               WR_CFG bits 2:0
0               1               WR_CFG bits 5:3
1               0               WR_CFG bits 8:6
1               1               WR_CFG bits 11:9
=============== =============== ==================

The meaning of a code (the shift of the transition in the write driver) is
the driver's. All zero, the reset value, means no precompensation. For
example, the cells 0, 1, 1, 0 after a run of zeros have transitions at the
second and fourth cell. Each of them has a non-transition on both sides, so
both take entry 0. For 0, 1, 0, 1 every cell from the second on has a
transition, and the inner ones take entry 3.

Write data stream
-----------------

Each track's stream goes into a buffer of two bytes in the track's ring. The
stream is served only in the cycle in which the track's state is at the head
of the ring (the head cycle), which is the cycle before its writer bus slot.
``wr_tready`` of slot s can therefore be high only in cycles t with
(t + 1) mod 4 = s.

The ready of a head cycle is a register loaded in the cycle before, from
the state that the track carries into the head cycle. The start, tick and
byte of the head cycle itself do not enter it. Ready is high when all of
the following hold:

* TRK_CTRL.WRITE_EN is set in the head cycle (as applied, from cycle S + 2
  of its write),
* the carried state is in the preamble, sync mark, training burst, a
  codeword or a resync mark of a sector,
* the carried buffer holds at most one byte,
* no byte with TLAST has been taken since the carried sector started.

Two cases follow from this. In the head cycle that applies a start from
idle the carried state is idle, so ready is low, and the sector's first byte
can be taken in the next head cycle. In the head cycle that applies a
SECTOR_ARM restart of a sector being written, ready is that of the old
sector, so it is low when the old sector's buffer is full, its TLAST byte
has been taken or it has reached its postamble. A byte taken in that cycle
is stored after the restart has cleared the sector state, so it belongs to
the new sector, and its TLAST ends the new sector's data. Ready is low from
the head cycle after the tick that chooses the last bit before the
postamble (the head cycle whose next bit is the first postamble bit) until
the next start.

A byte taken in a cycle is first used at the next frame of the track. A
track therefore takes at most one byte per frame, which is eight times its
fastest bit rate.

At the tick of a payload bit, the formatter takes the next bit of the oldest
buffered byte. A byte whose eight bits are used leaves the buffer.

Underrun
~~~~~~~~

Tape cannot stop, so a stream that runs dry cannot hold the write. When the
tick of a payload bit finds the buffer empty (at the start of that cycle),
that bit and the rest of the codeword's payload bits are written as 0, the
parity bit is computed over them as usual, and the track raises UNDERRUN
(``wfmt_event`` bit 14 with ``wfmt_event_track``, one cycle after the tick's
head cycle). The next codeword takes stream bits again. A codeword that
underruns raises one event however many bits it pads.

A byte with TLAST that is not the sector's last byte ends the sector's data:
no further byte is taken, and every following codeword underruns.

Misplaced TLAST
~~~~~~~~~~~~~~~

At the tick of the sector's last payload bit (bit 62 of codeword NUM_CW − 1),
when that bit comes from the stream and no codeword of the sector has
underrun, the byte that it comes from must have been taken with TLAST in this
sector. Otherwise the track raises UNDERRUN
once, in the same way as an underrun (one cycle after the tick's head cycle).
The sector keeps its length and its bits, because tape cannot stop. This
catches the two faults that underrun alone does not see:

* missing TLAST, where the host's sector has the right length but its last
  byte comes without TLAST,
* late TLAST, where the host sends more bytes than the sector holds.

An early TLAST pads the rest of the sector, so it raises UNDERRUN as an
underrun, and the last bit is then not checked. After an underrun the stream
lags the sector by the padded bits, so its TLAST byte cannot line up, and the
check is skipped because the sector has been counted already. A TLAST taken in an earlier
sector does not count. In either fault the bytes that follow the sector's last
byte stay in the buffer and the stream, and they become the first bytes of
the next sector, so every later sector is shifted. Software should clear
WRITE_EN, which empties the buffer, and start the stream again at a sector
boundary. For example, with NUM_CW = 2 the host sends 16 bytes. If byte 15
comes without TLAST and byte 16 (the first byte of the next sector) is
already waiting, the formatter can take it into the buffer during the last
codeword, the last bit's byte has no TLAST, and UNDERRUN is counted once.

Start, stop and resets
----------------------

A sector starts when TRK_CTRL.WRITE_EN rises, or at a SECTOR_ARM pulse while
WRITE_EN is set. SECTOR_ARM also arms the read side of the track, which has
no effect while TRK_CTRL.ENABLE is low. For a write whose setup phase is in
cycle S, the start is applied in the track's first head cycle at or after
S + 2, which makes frame 0 the track's first bus slot at or after S + 3.
Frame 0 has no tick.

At the start the track clears its accumulator, its sector position, its
training register and its TLAST and underrun state, and it drops a byte of
which some bits were already used. Whole bytes in the buffer stay and become
the first bytes of the new sector. A start in the middle of a sector abandons
that sector: its gate falls in the bus slot of frame 0, and the new sector
begins as above.

When WRITE_EN is cleared, ``wr_tready`` is low from cycle S + 2 on, and in
the track's next head cycle the track goes idle, its gate falls and its
buffer is emptied. A sector that ends normally leaves the track idle with
WRITE_EN still set, and the next sector needs a SECTOR_ARM.

TRK_CTRL.ENABLE, a context reset and the read side's sector arm do not touch
a sector that is being written, and the writer does not depend on the read
path. A block reset empties every buffer and leaves every track idle.

Implementation
--------------

The per-track state (mode, field counter, row and resync counters, training
register, accumulator, two-byte buffer, the last three NRZ bits and a few
flags, about 90 bits) rides in a four-deep ring. The head stage decodes the
track's registers, runs the oscillator and the field sequence, and writes the
updated state back to the ring's tail. The oscillator's ``sum − P`` is formed
for every slot's WR_PERIOD in parallel and the head slot's result is then
selected, so the slot decode is not in front of the subtract. The field counter counts down from
the field length minus one, so it is directly the index of the mark pattern
bit and of the tone bit (PRE_WORD[count mod 4]). The write gates, the pending
SECTOR_ARM flags and the ready outputs are plain per-track flops.
