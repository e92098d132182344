Output scheduler
================

The output scheduler (``rft_out``) sits at the top and turns the segment rings
of all lanes into one 64-bit AXI4-Stream. It sends rows in order, and within a
row the segment of every participating track in global track order. A row
waits until every participating track has written it, so the stream is
deskewed across the tracks. A track that falls too far behind the leading
track is timed out, and when a ring would overflow under backpressure a row
is discarded and the next row is flagged. The beat layout and the TUSER
fields are given in :doc:`../interface`.

Ports
-----

In the table, NL is ``NUM_LANES`` and NT is ``NUM_LANES * TRACKS_PER_LANE``.
Per-lane and per-track groups are indexed like the top-level ports.

======================= ==== ========= ===============================================
Port                    Dir  Width     Description
======================= ==== ========= ===============================================
``ctrl_out_cfg``        in   32        GLB_OUT_CFG, skew limit in bits 7:0
``seg_rd_req``          out  NL        Beat read per lane
``seg_rd_track``        out  2·NL      Slot to read
``seg_rd_beat``         out  3·NL      Beat to read
``seg_rd_data``         in   64·NL     Beat data, two cycles after the read
``seg_pop``             out  NL        Free the oldest segment of a slot
``seg_pop_track``       out  2·NL      Slot to pop
``seg_count``           in   3·NT      Complete segments per track
``seg_head_row``        in   12·NT     Row of the oldest segment
``seg_head_meta``       in   9·NT      Side information of the oldest segment
``frm_pos``             in   18·NT     Framing position per track, {row, bit}
``frm_pos_found``       in   NT        Position comes from a found mark
``frm_active``          in   NT        Track is in a sector
``lregs_enable``        in   NT        TRK_CTRL.ENABLE per track
``out_event``           out  16·NL     Events per lane, for one cycle
``out_event_track``     out  2·NL      Slot the events belong to
``out_overflow``        out  1         One cycle per discarded row
``m_axis_tdata``        out  64        Stream data
``m_axis_tvalid``       out  1         Stream valid
``m_axis_tready``       in   1         Stream ready
``m_axis_tlast``        out  1         Beat 4 of a segment
``m_axis_tuser``        out  32        Segment side information
======================= ==== ========= ===============================================

Every output is a register and every output is zero while the unit is in
reset. In particular ``m_axis_tvalid`` is low, so no transfer completes.

Rows
----

The scheduler keeps a row counter R, the next row to send. It is 0 after
reset. For every track it looks at the oldest segment in the ring and at the
framing state, and it decides what the track gives to row R.

Participation
~~~~~~~~~~~~~

A track takes part in rows while it is enabled and either active in the
framing unit (a found or flywheeled position, until its sector ends) or holding
segments. A track that has not found its preamble, or has ended its sector and
sent its last segment, takes no part and holds no row back.

A track becomes a member when it is enabled and active. It stays a member
while it is disabled, until the next row starts, and it stops being a member
as soon as it is seen enabled but inactive. Membership only matters for a
track that is disabled before its segment of row R arrives. Such a track
still gets a segment in row R, sent as an erased TIMEOUT segment, and drops out
from the next row on. A track whose sector ends normally is owed nothing,
because its framing stays active until its last segment is counted and then
goes inactive while the track is still enabled. For example, when four tracks
finish a sector and are disabled later, no TIMEOUT segment follows their last
row. A track that is disabled and enabled again before the next row starts is
not owed a segment either.

Decisions for row R
~~~~~~~~~~~~~~~~~~~

The scheduler applies the following rules to every track, in this order of
precedence.

===================================================== ===============================
Track state                                           Action
===================================================== ===============================
Disabled, ring not empty                              Drop the oldest segment
Fresh (new base due, no old segment left)             Wait for the base
Next row below the track's base B                     Not in row R
Enabled, oldest segment has a row below R             Drop it (late or discarded)
Enabled, oldest segment has row R                     Send it in row R
Enabled, oldest segment has a row above R             Send TIMEOUT in row R
Disabled, ring empty, member                          Send TIMEOUT in row R
Enabled, active, ring empty, lagging                  Send TIMEOUT in row R
Enabled, active, ring empty, not lagging              Wait
Anything else                                         Not in row R
===================================================== ===============================

Drops are made first, one per lane and cycle, and the decisions are taken
again afterwards. Row R starts when no track waits and at least one track is
sent or timed out. The scheduler then fixes the list of the row's segments and
sends them in global track order. A row is never changed once it has started,
except that an overflow can cut it short (see below). When no track takes
part at all, R returns to 0, so every sector starts again at row 0, like the
framing unit's rows.

Row base
~~~~~~~~

Every track has a row base B, and its segment of framing row r belongs to
scheduler row B + r. Its position for the skew test is likewise
64·(row + B) + bit. B is 0 after reset and whenever R returns to 0.

Every pass of rows also has a first row F, the row that the found tracks'
row 0 lines up with. F is 0 after reset and whenever R returns to 0. A track
that has missed its mark can flywheel far ahead of its data, and the rows it
starts alone say nothing about where the other tracks' data lies. So when
the first track with a found position becomes a member after R last
returned to 0, F is set to the next row N, and it stays there until R
returns to 0 again. N is taken after any row started or discarded in the
same cycle. Until then F stays 0, so a pass without found tracks places its
tracks as if F did not exist.

When a track becomes a member while the next row N already lies more than
the skew limit beyond F (64·(N − F) greater than the limit), the track would
only lag, so it is taken to start a sector of its own. Its base then lines it up
with the leader (see below), rounded to the nearest row, but is never below
N, so nothing of it is judged late:

   B = max(N, ⌊(L − p + 32) / 64⌋)

where L is the leader's position and p the track's own framing position
64·row + bit, both as bit counts in the cycle in which B is written, which is
the cycle after the track takes its base (see below). L is the leader of the
lag test below and reaches the scheduler a few cycles late, like the positions
there. The second term only counts while a leader exists and the difference is
not negative. In any other case, such as a track that finds its sync mark a
little after the others, B is set to F and the track is deskewed against the
others as before. A track that has already been in a row since R last returned
to 0 joins again only with a new sector, which must follow its earlier rows,
so it takes its base by the formula whatever the skew limit.

For example, with the skew limit at 64 a track that starts its sector while
the others send row 40 and have just begun row 41 joins with B = 41, its row 0 goes out
in row 41 and nothing of it is dropped as late. TUSER carries the row of the
track's own sector, the scheduler row less B, so that track's segments show
rows 0, 1, 2 and so on while its neighbours in the same rows show 41, 42, 43.

In another example the skew limit is 64, track 1 misses its mark and
flywheels 100 bits ahead of its data, and track 0 finds its mark 10 bits
after its own data begins. Track 1's row 0 is complete before track 0 becomes
active, so scheduler row 0 goes out with track 1 alone. Track 0 then joins
while N is 1 and is the first found track, so F becomes 1 and track 0 takes
B = 1. Its row 0 goes out in row 1 beside track 1's row 1, and nothing of it
is late. A found track that joins shortly after track 0 takes B = F = 1 by
the same rule and stays aligned with it. Note that a flywheeled track whose
base is written before track 0 joins still takes B = 0, because F is 0 then.

When the others run ahead of the rows sent, for example under backpressure,
the leader's term is larger than N. The rows from N to B − 1 then go out
without the track, because its sector lines up with the leader's later rows,
and the track does not lag the leader by the backlog. When no other track
takes part in those rows, R returns to 0 as for any finished pass, and B
with it.

A track that joins while its ring still holds segments takes its base
later. This is the case of a track that ends its sector and starts the next
one under backpressure. At the join the ring holds only segments of the old
sector, because the framing unit keeps the track active until its last
segment is counted, and the new sector's first segment follows at least a
codeword after the join. The scheduler counts them at the join (the ring's
count, less a pop of the track in that cycle) and lowers the count with every
pop of the track. While the count is above zero the head of the ring is an
old segment. It is judged against the old base and goes out, or is dropped
as late, with the ROW of its own sector, as if the track had not joined.

The new base is taken in the first cycle after the join in which the count
is zero and the track has no segment in the row being sent, either held for
reading or as a TIMEOUT segment still to go. A track that joins again while
its base is still due does not take it in that join cycle either, and waits
for the count of the new join. B is then set by the formula above whatever
the skew limit, because the new sector must follow the old one. A track that
joins with an empty ring takes its base by the rule above, from the cycle
after the join on. One track takes its base per cycle, the lowest track
first, and the others wait a cycle. Until then
we call the track fresh. Its head, if any, is a segment of the new sector,
which is neither sent nor dropped, and the track counts as waiting, so no
row is decided without it. The new sector's
segments are thus only ever judged against their own base, and none of them
is dropped as late for the old sector's rows.

A base is taken over two cycles, because choosing the lowest track, selecting
its position and the arithmetic of the formula do not fit one clock cycle. In
the take cycle the track is chosen and stops being fresh. In the next cycle B
is computed with N, L and p of that cycle and written. A discard in the take
cycle has then already moved N on, so B is never below the next row when it is
written. The take restarts the settling of the status, like a pop, and the
settling lasts until the status has seen the written base, so no row is
decided on a stale base.

When the last old segment is sent in row R, the pop comes while R is being
sent and N is R + 1, or the next row that was not discarded. For example, a
track whose old sector ends with its row 2 in scheduler row 2 pops that
segment when its new sector is at bit 137 (p = 137) and the leader at bit
380. It takes B = max(3, ⌊(380 − 137 + 32) / 64⌋) = 4. Row 3 goes out without
it, and rows 4 and 5 carry its new rows 0 and 1 in TUSER.

A track that ends the new sector before the old one has drained keeps its
pending base, so a short sector behind a backlog is placed as well. Such a
track can even join a third time while segments of its first sector still
wait. The ring then holds three sectors, the old one, a middle one that has
ended and the newest one. At that join the old count goes on, and a second
count per track takes the middle sector's segments, the ring's count less
the old count. When the old count reaches zero the middle sector takes its
base like any fresh track, by the formula with the track's current position.
In the cycle in which that base is written, the middle count moves into the
old count and the newest sector's base becomes due again. The middle
sector's segments are then judged against their own base, and the newest
sector waits for its base until they have left, as in the two-sector case.
When R returns to 0 while a middle sector waits, or in the cycle of a join
behind old segments, every base goes to 0 as usual, but the track's next
base stays due.

For example, a track reads three sectors of one row behind a backlog, and its
first row 0 waits for scheduler row 6. At its third join the ring holds that
segment and the middle sector's row 0, so the old count stays 1 and the
middle count becomes 1. When no other track is active, the track leads
itself and the formula gives the next row. Once row 6 has popped the old
segment, the middle sector takes B = 7, and once its row 0 has left in row 7
the newest sector takes B = 8.

The scheduler keeps only one middle sector. A fourth join while the first
sector still waits would count both later sectors as middle ones, and the
checker flags it. It needs two whole sectors to pass behind a backlog of at
most six segments.

The scheduler also keeps a next row, which is R while R is being decided and
R + 1 once R has started, or further on when later rows were discarded. The
ring state is compared with the next row, so drops go on while R is being
sent. The segments of row R that are still to be read stay in their rings,
and any other segment below the next row, such as a late segment of a
timed-out track, is dropped at once. A lane pops one segment per cycle, so a
drop waits while the lane pops a segment that has just been read.

A TIMEOUT segment carries zero data on its five beats, ERASE = ``4'b1111``,
PARITY = 3 and TIMEOUT set, and SYNC, RESYNC and UNSYNC clear. A sent segment
carries its stored side information with TIMEOUT clear. Every segment of the
first row sent after a discard carries OVERFLOW.

Skew limit and timeout
~~~~~~~~~~~~~~~~~~~~~~

The leader is the enabled, active track with a found position (``frm_pos``
as a bit count 64·(row + B) + bit) furthest ahead. A track is lagging when the
leader is more than the skew limit (GLB_OUT_CFG bits 7:0) bits ahead of it.
While any track is found only found tracks can lead, so a track whose
position is flywheeled never times out a found track's good segments,
however far ahead its flywheel runs. A flywheeled track can itself lag and be
timed out. When no active track has a found position, the furthest
flywheeled track leads instead. A track whose decisions stop then falls
behind the others and is timed out after the skew limit, so it never holds
the rows of the other tracks for ever.

The segment of a timed-out track arrives after its row has left. It is then
dropped and raises LATE_DROP for that track. A track that keeps lagging is
timed out in every row and loses every segment.

The positions reach the scheduler a few cycles late and move by one bit per
frame at most, so a lag within two bits of the limit may or may not time out.
A lag of at most the limit minus 2 never times out, and a lag of at least the
limit plus 2 that lasts while the row waits always does.

Overflow
~~~~~~~~

A ring would overflow when its track is enabled and active and the ring holds
six segments. Late segments are dropped first, and if a full ring remains,
the scheduler discards the oldest row that has not started. That is row R
while it waits, and the next row while R is being sent. The next row moves on
by one, and the segments of the discarded row are dropped from every ring
without LATE_DROP, also those that arrive later. A full ring whose oldest
segment belongs to the discarded row is freed at once.

A ring frees only its oldest segment, so a discard cannot free a ring whose
oldest segment is the unread segment of row R, the row being sent. Only
when such a ring is full is row R cut. A fresh track that still owes row R
its TIMEOUT segment cannot take its base, and its head is not dropped, so
its full ring cuts row R as well. A fresh track that is not in row R takes
its base at once and is never the cause of a discard. The segment being read is finished
first, and the part of row R that has not been read yet is treated like a
discarded row. The stream then shows row R with fewer tracks, followed by the
next row with OVERFLOW. A row that was started during a stall and cut before
any of its segments was read counts as discarded and never appears.

For example, when the stream stalls on the first beat of row 0 with tracks 0
and 1 already read into the FIFO, tracks 2 and 3 still hold row 0 and fill
one codeword earlier than tracks 0 and 1. Their rings decide the outcome:

* If track 0 fills first, because tracks 0 and 1 run more than a codeword
  ahead (which needs a skew limit above 64), row 1 is discarded. When the
  stream resumes before the rings of tracks 2 and 3 fill, row 0 goes out
  whole and row 2 carries OVERFLOW.
* If track 2 fills first, which is the case at equal positions, row 0 is cut
  after tracks 0 and 1 and row 1 carries OVERFLOW.

Each discarded or cut row pulses ``out_overflow`` once, which rft_ctrl counts
in GLB_OVERFLOW_COUNT. The full track raises OVERFLOW in its lane's
``out_event`` (the lowest full slot of each lane, once per discard or cut).
The next row sent carries OVERFLOW.

Of the six segments of a ring, one belongs to the row being sent and about
one more fills while a row of 32 tracks drains, which leaves four codewords of
backlog. At 80 Mb/s on all tracks a codeword takes 267 cycles, so a full stall
of about 1,000 cycles is absorbed without a discard. A ring reaches six
segments 15 bits before the next codeword needs room for its first beat (15
frames or more), and a discard or cut frees the ring well within that time,
so the segment buffer never has to refuse a segment.

Sending
-------

The scheduler reads a segment's five beats from its lane back to back, one
read per cycle, and pops the segment together with the read of beat 4. A
TIMEOUT segment takes the same path without a read. Read data comes back two
cycles after the read and passes through a nine-entry FIFO and a final
register that drives the stream. The TUSER row of a segment is taken when its
beat 0 is issued and kept for beats 1 to 4, so it does not move if the
track's base changes while the segment is issued. A segment is only started when the FIFO has
room for its five beats on top of every beat still in flight, so a started
segment always finishes and nothing is ever dropped under backpressure.

The stream follows the AXI4-Stream rules. Once ``m_axis_tvalid`` is high it
stays high, with TDATA, TUSER and TLAST unchanged, until ``m_axis_tready`` is
high. While segments are ready and ``m_axis_tready`` is high, one beat leaves
in every cycle within a row, and the stream pauses for five cycles between
rows while the next row is decided. At 80 Mb/s on all 32 tracks a row
of 160 beats is due every 267 cycles, so the stream needs 60% of the cycles,
and 75% of those with ``m_axis_tready`` low 20% of the time.

Events
------

A track raises LATE_DROP when one of its late segments is dropped and
OVERFLOW when its full ring forces a discard or a cut. Drops of a disabled
track's segments and of discarded rows raise no event.

The lane counters take one event of a code per track and frame (see
:doc:`../interface`), because an event waits in a single pending bit until
its track's turn. Drops are not slot-locked, though. A lane can drop a
segment in every cycle, so a track's ring of six segments could lose several
LATE_DROP events within one frame, and a drop and a discard in one cycle can
belong to different tracks. We therefore count each track's events in two
small queues, a 3-bit count of LATE_DROP and a 2-bit count of OVERFLOW. A
free-running slot counter gives each track a turn every fourth cycle, and in
its turn a track sends one of each code that it holds on ``out_event``, with
``out_event_track`` set to its slot. Every code of a track thus reaches the
lane at least four cycles after its previous one, whatever the phase of the
lane counters, so no event is merged, and it reaches the counter within
4·n cycles when it is the n-th event waiting.

The queues cannot overflow. A track can have at most six segments to drop
before a new segment arrives, which takes a codeword (64 frames or more),
while its queue drains by one every frame. A discard or cut frees the track's
ring, and the ring fills again only after a codeword, so two OVERFLOW events
never wait together for long. The checker asserts that no queue is full when
an event arrives and that no code of a track is sent twice within a frame.
The lane counters keep their own assertion that no event finds its pending
bit set.
