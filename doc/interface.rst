Interface
=========

The block has one clock and one reset. Every port below is sampled or driven
on the rising edge of ``clk``. The block is built from ``NUM_LANES`` lanes of
``TRACKS_PER_LANE`` tracks. The global index of a track is
``lane * TRACKS_PER_LANE + slot``, and per-track and per-lane port groups are
flattened vectors in which index 0 sits in the least significant bits.

Parameters
----------

=================== ======= ======= =====================================
Parameter           Range   Default Meaning
=================== ======= ======= =====================================
``NUM_LANES``       1 to 8  8       Lanes, each with its own detector
``TRACKS_PER_LANE`` 2 to 4  4       Tracks that share one lane
``FIR_TAPS``        8 to 14 10      Equalizer taps
=================== ======= ======= =====================================

Ports
-----

In the table, NL is ``NUM_LANES`` and NT is ``NUM_LANES * TRACKS_PER_LANE``.

===================== ====== ========= ==============================================
Port                  Dir    Width     Description
===================== ====== ========= ==============================================
``clk``               in     1         333.33 MHz clock
``rst_n``             in     1         Reset, asserted low asynchronously, released
                                       synchronously inside the block
``adc_sample``        in     8·NL      ADC code per lane, two's complement
``adc_frame``         in     NL        High with the sample of slot 0
``afe_valid``         out    NL        One AFE code update in this cycle
``afe_track``         out    2·NL      Slot of the track that the update is for
``afe_vga``           out    8·NL      VGA code, unsigned
``afe_offset``        out    8·NL      Offset-DAC code, two's complement
``wr_tdata``          in     8·NT      Write data byte per track
``wr_tvalid``         in     NT        AXI4-Stream valid per track
``wr_tready``         out    NT        AXI4-Stream ready per track
``wr_tlast``          in     NT        Last byte of a sector's data
``wb_strobe``         out    NL        Bit-cell strobe of the writer bus
``wb_track``          out    2·NL      Slot of the track the bit cell belongs to
``wb_nrz``            out    NL        NRZ write bit
``wb_precomp``        out    3·NL      Precompensation code
``wb_gate``           out    NT        Write gate per track
``paddr``             in     18        APB3 address, byte address
``psel``              in     1         APB3 select
``penable``           in     1         APB3 enable
``pwrite``            in     1         APB3 write
``pwdata``            in     32        APB3 write data
``prdata``            out    32        APB3 read data, valid with ``pready``
``pready``            out    1         APB3 ready
``pslverr``           out    1         APB3 error, valid with ``pready``
``m_axis_tdata``      out    64        Soft-bit stream data
``m_axis_tvalid``     out    1         Soft-bit stream valid
``m_axis_tready``     in     1         Soft-bit stream ready
``m_axis_tlast``      out    1         Last beat of a segment
``m_axis_tuser``      out    32        Segment side information, see below
``irq``               out    1         Level interrupt, high while any enabled
                                       status bit is set
``servo_sample``      in     8         Servo ADC code, two's complement
``servo_frame``       in     1         High with the sample of servo head 0
``m_servo_tdata``     out    64        Servo record
``m_servo_tvalid``    out    1         Servo stream valid
``m_servo_tready``    in     1         Servo stream ready
``m_servo_tlast``     out    1         High with every record
===================== ====== ========= ==============================================

ADC input
~~~~~~~~~

Each lane receives one ADC code per clock. The sample in the cycle in which
``adc_frame`` is high belongs to slot 0, and the next three cycles carry slots
1, 2 and 3. The frame is four cycles long whatever ``TRACKS_PER_LANE`` is, and
the samples of slots at or above ``TRACKS_PER_LANE`` are ignored. Each track is
therefore sampled at 83.33 MS/s. A code of −128 or +127 is a full-scale
(saturated) sample.

When ``adc_frame`` arrives in a cycle that the lane does not expect to be slot
0, the lane takes the new position, flags the samples of the affected frame
as erased, counts a frame error (``EVT_FRAME_ERR``) on every enabled track of
the lane and sets its interrupt status. The lane's internal slot order does
not jump, so tracks keep their own state across the realignment.

AFE control bus
~~~~~~~~~~~~~~~

A lane sends at most one update per cycle. An update carries the track's slot
and both of its current codes, and is sent in the track's own slot whenever
either code has changed since the last update for that track. After reset, and
when a track is enabled, one update with the track's register values is sent.

Writer bus and write data
~~~~~~~~~~~~~~~~~~~~~~~~~

Each track has its own write data stream, an AXI4-Stream completer with a
byte-wide TDATA. The lane's write formatter turns the stream into the bits of
a sector and sends them, one bit cell per strobe, on the lane's writer bus.
:doc:`units/wfmt` gives the sector layout, the bit timing and the
precompensation table exactly. The points that the ports alone show are
these.

* ``wr_tready`` of slot s can be high only in cycles t with
  (t + 1) mod 4 = s, and only while the track writes a sector, has not
  reached its postamble and has room for a byte. A track therefore takes at
  most one byte per frame.
* The ready of a head cycle is decided from the state that the track
  carries into that cycle, before the cycle's own update. It is therefore
  low in the head cycle that applies a start from idle, and the first byte
  of the sector can be taken in the next head cycle. At a SECTOR_ARM that
  restarts a sector being written it follows the old sector's state, and a
  byte taken in that head cycle belongs to the new sector. It is low from
  the head cycle whose next bit is the first postamble bit.
* ``wr_tready`` is low in reset and in every cycle in which TRK_CTRL.WRITE_EN
  of the track is low, so no byte is taken by a writer that is idle or
  disabled.
* The payload is read least significant bit first. Stream bit i is bit
  (i mod 8) of byte ⌊i/8⌋, and each codeword takes the next 63 stream bits as
  its bits 0 to 62, bit 0 written first. Bit 63 makes the codeword's parity
  even.
* In cycle t the writer bus carries slot t mod 4 in ``wb_track``, counted
  from the first cycle after reset. A track has at most one strobe per frame.
  ``wb_nrz`` and ``wb_precomp`` are zero without a strobe.
* ``wb_gate`` of a track rises with the strobe of the sector's first cell and
  falls one bit period after its last cell, in the bus slot where the next
  cell would have been strobed.
* When the stream runs dry in the middle of a codeword, the rest of the
  codeword's payload is written as zeros with correct parity, and the track
  raises UNDERRUN. The write goes on, because tape cannot stop.

Register port
~~~~~~~~~~~~~

The register port is an APB3 completer. A transfer takes its setup phase and
an access phase that lasts until ``pready`` is high. The number of wait states
is not fixed, and a requester must wait for ``pready``. ``pslverr`` is high
with ``pready`` when the transfer is refused, and a refused write changes no
register. A transfer is refused when

* ``paddr[1:0]`` is not zero,
* the block field selects neither a built lane, the servo block nor the
  global block,
* the block field selects the global block and the track field is not zero,
* the block field selects a lane and the track field a slot at or above
  ``TRACKS_PER_LANE``,
* the offset is not a register of the tables below, or
* a write to ``TRK_BIT_PERIOD`` is outside its legal range (the whole
  written word counts, so a write with any of bits 31:24 set is refused).

A refused read returns zero in ``prdata``. In a build of one lane, for
example, blocks 1 to 7 are refused like blocks 10 to 15, with ``pready`` in
cycle S + 2, and no lane sees the transfer. A write to a read-only register is ignored and not refused. Reads of reserved
bits return zero.

Call the cycle of a transfer's setup phase S. A write to a track register or
a global register is applied at the clock edge that ends cycle S + 1, so the
units see the new value from cycle S + 2 on. The command bits of TRK_CTRL
(CTX_RESET, PHASE_LOAD, SECTOR_ARM) and a TRK_PHASE_STEP write reach the
units as one-cycle pulses in cycle S + 2. ``pready`` is high in cycle S + 3
for a track register and in cycle S + 2 for a global register. A refused
transfer to a built block is answered in the same cycle as a register of
that block: in cycle S + 3 for an offset that is no register of a lane or of
the servo block, and in cycle S + 2 for the global block. A misaligned
address in any block, and a slot at or above ``TRACKS_PER_LANE`` of a built
lane, are answered in cycle S + 2, because they never reach the lane or the
servo block. A COUNT write is
answered in cycle S + 3. FIR_COEF and
the detector's registers are passed on to their unit in cycle S + 2, and their
chapters give when the unit applies them.
A COUNT read takes up to three cycles longer (see the counters below). A
read returns the value that the register held in cycle S + 1. Each unit
chapter says in which of its pipeline stages it samples a register, and so in
which slot a new value first acts.

Soft-bit output stream
~~~~~~~~~~~~~~~~~~~~~~

The output is an AXI4-Stream requester. A segment is one codeword of one
track and goes out as five beats. Beat 0 carries the 64 hard bits, with the
first bit of the codeword in bit 0. Beats 1 to 4 carry the 4-bit
reliabilities of bits 16·(beat−1) to 16·(beat−1)+15, with bit i of the beat's
range in ``tdata[4i+3:4i]``. ``m_axis_tlast`` is high on beat 4. TUSER is the
same on all five beats of a segment except for the beat index.

========= ============ ==================================================
Bits      Field        Meaning
========= ============ ==================================================
4:0       TRACK        Global track index
16:5      ROW          Codeword index within the sector
19:17     BEAT         Beat index, 0 to 4
23:20     ERASE        Erasure mask, bit i covers codeword bits 16i to 16i+15
24        SYNC         The track's position comes from a found sync or resync mark
25        RESYNC       First row after the track realigned at a resync mark
27:26     PARITY       0 passed, 1 failed, 2 corrected, 3 not checked
28        OVERFLOW     One or more rows were discarded just before this row
29        TIMEOUT      The segment was not available in time and is sent erased
30        UNSYNC       The track's position is flywheeled, the segment is erased
31        reserved     Zero
========= ============ ==================================================

A segment with TIMEOUT or UNSYNC set has ERASE = ``4'b1111`` and PARITY = 3.
Rows are sent in order, and within a row the participating tracks are sent in
global track order. A track that starts its sector while the others are more
than the skew limit into theirs joins with a row base: its row 0 goes out in
the scheduler's next row, or in the row that lines it up with the leading
track when the tracks run ahead of the rows sent, and its ROW field counts from 0 in its own sector
while its neighbours' segments in the same scheduler rows carry their own
rows (:doc:`units/out`). Rows that flywheeled tracks send before any track has
found its mark do not count here, so a track that flywheels ahead of its data
never makes a found track's segments late. A track that starts a new sector while segments of its previous
sector are still waiting keeps both: the old segments leave first, in order
and with the ROW values of their own sector, and the new sector's segments
are placed by their own base, so none of them is judged late against the old
sector's rows. That base is fixed when the last old segment has left, and
the new sector's row 0 goes out no earlier than the row after the one that
carried that segment. The output never drops
a beat under backpressure. When a
track's segment ring would overflow, the oldest row that has not started is
discarded on every track, the next row sent carries OVERFLOW, and the
overflow counter and interrupt record it. A ring frees only its oldest
segment, so when the ring that fills holds the row being sent, that row is
cut after the segment in flight, and the next row carries OVERFLOW.

Reset
-----

The block has one clock domain and one reset input. Next to it, software has
four ways to restart part of a track. The table says what each one does, and
the paragraphs below give the port rules. A unit chapter gives the details of
its own state.

=================== ================================ ==========================================
Reset               Applied                          Effect
=================== ================================ ==========================================
Block reset         ``rst_n`` low                    Every register, counter, status bit,
                                                     buffer and memory pointer of the block
TRK_CTRL.ENABLE low From cycle S + 2, in the         The track's read path: its words carry
                    track's slot of each unit, for   valid low, its loops and framing are
                    at least 32 cycles               idle, it takes part in no row. A rising
                                                     ENABLE restarts the strobes and arms the
                                                     sync search
TRK_CTRL.WRITE_EN   From cycle S + 2 for             The track's write formatter: the writer
low                 ``wr_tready``, in the track's    goes idle, its gate falls and its two-byte
                    next head cycle for the rest     buffer is emptied. A rising WRITE_EN
                                                     starts a sector
TRK_CTRL.CTX_RESET  Pulse in cycle S + 2             The track's 16 detector contexts and 32
                                                     branch constants return to their
                                                     Euclidean-equivalent values, and the
                                                     statistics engine forgets their counts
                                                     and adapts the track again only from
                                                     its next training burst
TRK_CTRL.SECTOR_ARM Pulse in cycle S + 2             The framing unit restarts the sync
                                                     search. With WRITE_EN set, the writer
                                                     abandons any sector in progress and starts
                                                     a new one
=================== ================================ ==========================================

S is the cycle of the setup phase of the TRK_CTRL write. ENABLE is applied
low for at least 32 cycles after a write clears an applied ENABLE, from
cycle S + 2 to S + 33, because a word of the old run can take up to 21 cycles between two
units that read ENABLE, and each such word must meet the low phase and be
dropped. A write that sets ENABLE again earlier is applied in cycle S + 34,
and TRK_STATUS.ENABLED follows the applied value, while TRK_CTRL reads back
as written. For example, a track cleared and set by two back-to-back writes
restarts in cycle S + 34, exactly as if ENABLE had been written low for 32
cycles. A write that clears ENABLE within those cycles does not extend them. None of the track resets changes another register, a counter, an interrupt status bit or
another track. A register access to the track is served normally while any
of them is in effect.

Block reset
~~~~~~~~~~~

``rst_n`` resets the whole block. Its assertion takes effect at once. Its
release needs no timing relation to ``clk``, because two flops synchronize it
inside the block. The logic leaves reset at the second rising edge of ``clk``
after ``rst_n`` rises, or at the third when the rise falls in the recovery
window of the first. The first cycle after reset is the cycle after that
edge. No port accepts a transfer while the logic behind it is in reset. While
the block is in reset:

* ``pready`` and ``pslverr`` are low, so no APB transfer completes,
* ``wr_tready`` is low, so no write byte is taken,
* ``m_axis_tvalid``, ``afe_valid``, ``wb_strobe`` and every ``wb_gate`` are
  low,
* ``irq`` is low,
* ADC samples are ignored.

After reset every register holds its reset value, every track is disabled
and idle for writing, every counter and status bit is zero, and every memory
and buffer is treated as empty. ``wr_tready`` stays low after reset until
software sets WRITE_EN, and ``m_axis_tvalid`` until a track has a segment.

The block keeps nothing of an APB transfer that is in progress when
``rst_n`` falls. The requester holds the transfer until ``pready``, as APB
requires, and the block takes it again in the first cycle after reset, as if
its setup phase were in that cycle. It is answered with the usual timing and
response, on the registers as they are after reset. A write therefore takes
effect after the reset, and a read returns the value after the reset. A
setup phase that falls in reset, or in the first cycle after it, is served
the same way, so the requester needs no knowledge of the release edge. For
example, a write of GLB_OUT_CFG held through a reset of three cycles is taken
with S as the first cycle after reset, applied at the edge that ends cycle
S + 1 and answered with ``pready`` in cycle S + 2, and a read-back then
returns the written value.

The write and output streams need no such rule, because both of their
handshakes are levels. A write byte that is held with ``wr_tvalid`` through
a reset is taken once WRITE_EN is set again. A segment whose beats were on
``m_axis_tdata`` when the reset fell is not finished, and the first beat
after reset starts a new segment, so a receiver that counts beats must
restart its count at a block reset. The same holds for the servo stream.

Track resets
~~~~~~~~~~~~

A disabled read path ignores the track's ADC samples, and a writer with
WRITE_EN low takes no byte. A context reset stops no port: the detector goes
on detecting with the Euclidean-equivalent parameters. A SECTOR_ARM drops the
decision in the slot where it is applied and any codeword in progress, so the
segment of that codeword never appears on the output stream. For the writer,
the arm keeps whole bytes in the buffer for the new sector and drops a byte
of which some bits were used (see :doc:`units/wfmt`).

Lane word and slot conventions
------------------------------

Inside a lane, every pipeline stage carries a word in every cycle. A word is a
valid bit, the 2-bit slot of its track, the data and three flags. A word at
stage n in cycle t belongs to slot (t − n) mod 4, and its track field carries
that slot even when valid is low. A slot without a valid word (a skip, a
disabled track, a slot at or above ``TRACKS_PER_LANE``) carries valid low.

=========== ======= ========================================================
Flag        Bit     Set by
=========== ======= ========================================================
ERASE       0       Saturation, thermal asperity, dropout, frame error
FREEZE      1       Any ERASE source; adaptive updates that read the word hold
SLIP        2       The interpolant at which a cycle slip was reported
PRE         3       The interpolant that the preamble qualifier marks as the
                    preamble end, one per arming
=========== ======= ========================================================

Flags of input words that produce no output word are ORed into the next output
word of the same track.

Cycle 0 is the first cycle after reset. The front end's output carries slot 0
in cycle 0, and every stage n cycles further down resets its slot field to
(−n) mod 4, so the slot advances by one in every cycle from cycle 0 on and no
slot repeats after reset. The slot of a lane's ADC sample is decided by
``adc_frame`` and the front end's own delay, not by this count.

Register map
------------

The address is split as follows.

=========== =================================================================
Bits        Meaning
=========== =================================================================
17:14       Block. 0 to ``NUM_LANES`` − 1 select a lane, 8 the global block
13:12       Track slot within the lane (zero for the global block)
11:0        Byte offset within the track's or the global block
=========== =================================================================

Per-track registers
~~~~~~~~~~~~~~~~~~~

============ ==================== ==== ============ ===========================
Offset       Name                 Type Reset        Content
============ ==================== ==== ============ ===========================
0x000        TRK_CTRL             RW   0x0          Track control
0x004        TRK_BIT_PERIOD       RW   0x400000     Bit period in samples
0x008        TRK_START_PHASE      RW   0x0          Phase of the first strobe
0x00C        TRK_PHASE_STEP       WO   —            One-time phase step
0x010        TRK_STATUS           RO   0x0          Track state
0x014        TRK_IRQ_STATUS       W1C  0x0          Event status, bit per event
0x018        TRK_IRQ_ENABLE       RW   0x0          Event interrupt enables
0x020        FE_DC                RW   0x6A00       DC loop
0x024        FE_ASYM              RW   0x0          Asymmetry correction
0x028        FE_TA                RW   0x4_2030     Thermal-asperity detector
0x02C        FE_DROPOUT           RW   0x4_2008     Dropout detector
0x030        AGC_CFG              RW   0x80_0100    Fine gain and VGA code
0x034        AGC_LOOP             RW   see field    Gain loop
0x038        ITR_LOOP             RW   see field    Timing loop
0x03C        ITR_SLIP             RW   see field    Slip detection
0x040        EQ_CFG               RW   see field    Equalizer
0x044        DET_CFG              RW   0x580        Detector
0x048        DET_TARGET           RW   0x20         Target, scaled
0x04C        STAT_CFG             RW   0x0          Statistics engine
0x050        SYNC_PATTERN         RW   0x0          Sync mark
0x054        SYNC_CFG             RW   0x20         Sync search
0x058        RESYNC_PATTERN       RW   0x0          Resync mark
0x05C        RESYNC_CFG           RW   0x20         Resync search
0x060        SECTOR_CFG           RW   0x0          Sector layout
0x064        SECTOR_CFG2          RW   0x4          Sector layout, continued
0x068        PRE_CFG              RW   see field    Preamble
0x06C        WR_CFG               RW   0x2840_0000  Write formatter
0x070        WR_PERIOD            RW   0x400000     Write bit period
0x074        TRK_LOOP_FREQ        RO   —            Timing loop's bit period
0x078        TRK_LOOP_GAIN        RO   —            Gain loop's codes
0x07C        PRE_SEARCH           RW   0x0          Tone search window
0x080–0x0BC  COUNT[0..15]         RC   0x0          Event counters
0x100–0x134  FIR_COEF[0..13]      RW   see below    Equalizer taps
0x200        DET_STAGE_P1         RW   0x0          Staged predictor tap 1
0x204        DET_STAGE_P2         RW   0x0          Staged predictor tap 2
0x208        DET_STAGE_ADD        RW   0x0          Staged additive term
0x20C        DET_STAGE_WEIGHT     RW   0x0          Staged weight
0x210        DET_STAGE_TB0        RW   0x0          Staged T of branch 2c
0x214        DET_STAGE_TB1        RW   0x0          Staged T of branch 2c+1
0x218        DET_COMMIT           WO   —            Commit the stage to a context
0x300–0x3FC  DET_CTX[c].{P1,P2,   RO   0x0          Parameter store, context c at
             ADD,WEIGHT}                            0x300 + 16c
0x400–0x47C  DET_TB[b]            RO   0x0          Branch constant b
============ ==================== ==== ============ ===========================

The COUNT type RC means that any write clears the counter. A read of a WO
register (TRK_PHASE_STEP, DET_COMMIT) is not refused and returns zero.

AGC_LOOP, ITR_LOOP, ITR_SLIP, EQ_CFG, STAT_CFG, PRE_CFG, WR_CFG and WR_PERIOD
are plain storage for their unit. Each of them keeps only the bits of its
fields. A write stores the written value in those bits, the other bits read
as zero, and the reset value is the one given with the fields. A register
whose fields are not given yet keeps no bit and reads as zero.

FIR_COEF[i] exists for i below ``FIR_TAPS``. After reset the main tap,
i = ``FIR_TAPS`` / 2 rounded down, is 0x100 and the others are zero. While
the LMS loop runs, the taps other than the main tap change on their own. A
FIR_COEF access is served in the track's next slot at the equalizer input,
so ``pready`` follows the request by two to five cycles plus the register
port's own latency, and no track's words wait. A write sets the tap exactly
and cancels the track's LMS step of that slot, and a read returns the value
before that step. An LMS update of another track in the same cycle is not
affected. The equalizer chapter gives the cycle-level rules.

**EQ_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
0      LMS_EN         Run the track's LMS update (reset 0)
6:4    STEP           Step size μ = 2^−(17+STEP) per squared ADC code
                      (reset 0)
====== ============== ===================================================

The other bits are reserved. TRK_CTRL.ADAPT_HOLD also holds the LMS update.

**TRK_CTRL**

===== ============ ===================================================
Bit   Field        Meaning
===== ============ ===================================================
0     ENABLE       Track runs. While low the track's words carry valid
                   low, its segments are not produced and it does not
                   participate in rows. A clear is applied for at least
                   32 cycles (see Reset)
1     EUCLID       Euclidean branch metrics (predictors and bias off,
                   one fixed weight)
2     ADAPT_HOLD   Hold every adaptive loop of the track
3     DC_LOOP_EN   Run the DC offset loop
4     WRITE_EN     Write formatter runs. A rising WRITE_EN starts a
                   sector
8     CTX_RESET    Write 1 to reset the track's detector contexts.
                   Reads as 0
9     PHASE_LOAD   Write 1 to restart the track's strobes at
                   TRK_START_PHASE. Reads as 0
10    SECTOR_ARM   Write 1 to restart the sync search. Reads as 0
===== ============ ===================================================

When ENABLE rises, the track starts as if PHASE_LOAD and SECTOR_ARM had been
written, and the front end loads its offset code from FE_DC.

**TRK_BIT_PERIOD** holds the bit period in units of the sample period, as an
unsigned number with 21 fractional bits in bits 23:0. The legal range is
0x2028F6 (1.005 samples, a baud-to-sample ratio of 0.995) to 0xA00000 (5.0
samples, ratio 0.20), and the whole written word must lie in that range. The timing recovery chapter gives how the register
drives the strobes.

**TRK_START_PHASE** bits 15:0 hold, as an unsigned fraction of a sample
period, the phase at which the first strobe after a restart falls.

**TRK_PHASE_STEP** bits 15:0 hold a two's complement step in samples with
14 fractional bits. A write adds the step once to the track's strobe phase in
the track's next slot. A positive step delays the strobes, a negative one
advances them.

**TRK_STATUS**

====== ============== ===================================================
Bit    Field          Meaning
====== ============== ===================================================
0      ENABLED        TRK_CTRL.ENABLE as applied
1      POS_FOUND      The track's position comes from a found mark
2      FLYWHEEL       The track's position is flywheeled
3      LOSS_OF_SYNC   Loss of sync declared
4      IN_SECTOR      The track is inside a sector (participates in rows)
5      TA_ACTIVE      Thermal asperity in progress
6      DROPOUT_ACTIVE Dropout in progress
7      ACQUIRING      The preamble qualifier is in acquisition
8      LOCKED         The preamble qualifier has handed the loops to
                      tracking
9      TONE_MISS      The tone search window has closed at least once
                      since the track was armed, and no tone has been
                      found since
27:16  ROW            Row being framed
====== ============== ===================================================

**TRK_IRQ_STATUS**, **TRK_IRQ_ENABLE** and **COUNT[e]** use the event codes
below. An event sets its status bit and increments its 8-bit counter, which
saturates at 0xFF and keeps that value until it is cleared. An event
that a unit raises in cycle e sets the status bit from cycle e + 1 on, and
with the bit enabled ``irq`` is high from cycle e + 3 on. A TRK_IRQ_STATUS
write of 1 clears its bit at the edge that ends cycle S + 1. When the bit's
event is raised in that same cycle the event wins: the bit stays set and
``irq`` stays high, so an event is never lost to a clear that meets it.

The counters of a lane's tracks share one set of incrementers, which serves
each track once per frame. An event waits for its track's turn, so it
reaches the counter within four cycles. A COUNT read is answered in the
track's next turn, in cycle S + 1 to S + 4, and ``pready`` follows three
cycles later, in cycle S + 4 to S + 7. The value includes every event raised
up to cycle S + 1 and may include events of the next three cycles. A COUNT
write clears the counter in the same turn. An event that is still waiting,
or that reaches the counter in that very turn, counts after the clear, so the
counter reads 1. Every unit
raises a given event of a track at most once per frame, which the design
relies on and a bound checker asserts. The output scheduler, whose drops
are not slot-locked, keeps this by queueing its LATE_DROP and OVERFLOW events
per track and sending each track's in its own turn, so a burst of drops
reaches the counter one event per frame (see :doc:`units/out`).

Software is expected to read and clear the counters once per sector or at
an interrupt. We keep them at 8 bits because a larger count carries no more
information for that use: a sector with 255 failed codewords is lost either
way, and the status bit tells that an event happened while the counter was
full.

===== ================ ================================================
Code  Event            Raised when
===== ================ ================================================
0     SAT              A saturated ADC sample is flagged
1     TA               A thermal asperity starts
2     DROPOUT          A dropout starts
3     FRAME_ERR        A frame marker arrives in the wrong slot
4     SLIP             A cycle slip is reported
5     SYNC_FOUND       The sync mark is found
6     SYNC_MISS        The sync window closes without a mark, or the
                       tone search window (PRE_SEARCH) closes without a
                       tone
7     RESYNC_FOUND     A resync mark is found
8     RESYNC_MISS      An expected resync mark is not found
9     LOSS_OF_SYNC     Loss of sync is declared
10    PARITY_FAIL      A codeword fails parity
11    CORRECTED        A codeword is corrected
12    OVERFLOW         The track's ring forced a row discard
13    LATE_DROP        A segment arrived after its row was sent
14    UNDERRUN         A codeword was padded because the write stream ran
                       dry, or the sector's last byte came without TLAST
15    SINGULAR         A context solve found a near-singular system
===== ================ ================================================

**FE_DC**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
7:0    OFS_INIT       Offset-DAC code loaded when the track is enabled
11:8   DC_SHIFT       Slow loop gain, 2^−DC_SHIFT (reset 10)
15:12  DC_FAST_SHIFT  Loop gain during a thermal asperity (reset 6)
====== ============== ===================================================

**FE_ASYM** bits 9:0 hold ALPHA, two's complement. The front end chapter
gives its scaling.

**FE_TA**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
7:0    TA_THRESH      Baseline level in ADC codes that starts an asperity
                      (reset 0x30)
15:8   TA_RELEASE     Baseline level in ADC codes that ends it (reset 0x20)
19:16  TA_SHIFT       Baseline filter gain, 2^−TA_SHIFT (reset 4)
====== ============== ===================================================

**FE_DROPOUT**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
7:0    DO_THRESH      Envelope level below which the track is weak
                      (reset 0x08)
15:8   DO_COUNT       Samples the envelope must stay low (reset 0x20)
19:16  ENV_SHIFT      Envelope filter gain, 2^−ENV_SHIFT (reset 4)
====== ============== ===================================================

**AGC_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
9:0    FINE_GAIN      Unsigned gain with 8 fractional bits (reset 1.0)
23:16  VGA_CODE       VGA code sent to the AFE (reset 0x80)
====== ============== ===================================================

With AGC_LOOP.LOOP_EN high the loop takes both values as its start and
ignores later writes until LOOP_EN or ENABLE goes low.

**AGC_LOOP**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
0      LOOP_EN        Gain loop runs
1      SEARCH_EN      VGA range search runs before acquisition
5:4    OFS_HYST       Offset-DAC hysteresis in sixteenths of a code
7:6    ERR_MIN        Tracking error only from words with \|s\| ≥ 16 · ERR_MIN
11:8   ACQ_SHIFT      Acquisition loop gain, 2^−ACQ_SHIFT
15:12  TRK_SHIFT      Tracking loop gain, 2^−TRK_SHIFT
19:16  VGA_LATENCY    Frames from a VGA step to the first sample taken
                      with the new code (0 acts as 1)
23:20  SEARCH_STEP    VGA codes per search step
31:24  SEARCH_DWELL   Frames per search window (0 for 256)
====== ============== ===================================================

Every field resets to 0. The gain chapter gives the loop arithmetic, and
the front end chapter applies OFS_HYST.

**DET_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
3:0    DELTA_SHIFT    Right shift of Δ before saturation to 4 bits
                      (reset 0)
7:4    EUCLID_WMANT   Euclidean weight mantissa (reset 8)
11:8   EUCLID_WSHIFT  Euclidean weight shift (reset 5)
====== ============== ===================================================

The reset weight is 8·2^−5 = 1/4. With a weight of 1 the square of an
error of 64 or more in magnitude already reaches BM_MAX (64² = 4096), so
every branch with a large error got the same saturated metric and the detector lost the difference
between them. At 1/4 the largest error gives ⌊127²/4⌋ = 4032, below BM_MAX,
so no Euclidean metric saturates, and a target amplitude near 32 still
leaves ⌊e²/4⌋ a resolution of one unit for \|e\| ≥ 2. The metrics are four
times smaller than at a weight of 1, so the reset DELTA_SHIFT is 0 where it
was 2, which keeps the scale of the reliabilities.

**DET_TARGET** holds the target scaled to equalizer units: bits 7:0 hold
T0 = A, bits 15:8 hold T1 = A·g1 and bits 23:16 hold T2 = A·g2, each two's
complement. The ideal sample of bits a_k, a_k−1, a_k−2 (each ±1) is
a_k·T0 + a_k−1·T1 + a_k−2·T2.

**STAT_CFG** controls the statistics engine (:doc:`units/stat`). It resets to
zero, so the detector runs on register-loaded parameters until software
enables the engine. K below 4 is taken as 4 and K above 10 as 10. TGT_MU
below the larger of 12 and K + 4 (with K as taken) is taken as that value.
After ENABLE rises or a context reset, the engine adapts a track's target and
contexts from the fifth word of its next training burst on, and never from
the words in front of the burst.

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
0      CTX_EN         Context statistics and solver write the parameter
                      store
1      TGT_EN         Target adaptation drives T1 and T2
7:4    K              Forgetting exponent, 4 to 10
11:8   TGT_MU         Target LMS step 2^−TGT_MU, max(12, K + 4) to 15
17:12  MIN_COUNT      Updates before a context is solved
====== ============== ===================================================

**ITR_LOOP**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
0      LOOP_EN        Run the timing loop. While low the strobes follow
                      TRK_BIT_PERIOD
12:8   KP_ACQ         Proportional gain shift during acquisition
17:13  KI_ACQ         Integral gain shift during acquisition
24:20  KP_TRK         Proportional gain shift while tracking
29:25  KI_TRK         Integral gain shift while tracking
====== ============== ===================================================

Every field resets to 0. A gain shift K scales the Mueller-Muller error z to
(z·2^16) >> K, in units of
2^−21 samples for the proportional term and 2^−29 samples for the integral
term. The timing recovery chapter gives the loop and recommended values.

**ITR_SLIP**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
3:0    WIN            Slip window of 2^WIN error words, 0 turns the window
                      test off
27:16  BOUND          Bound on the frequency error during a hold, in units
                      of 2^−16 (66 is 0.1%), 0 turns the hold test off
====== ============== ===================================================

Every field of ITR_SLIP resets to 0.

**PRE_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
0      QUAL_EN        Run the preamble qualifier
13:4   LEN            Preamble length in bits
15:14  DET_BLOCKS     Qualifying 16-bit blocks in a row, minus one, that
                      find the tone
23:16  ACQ_LEN        Longest coarse acquisition gear in units of 4 bits,
                      which ends earlier once the loops have pulled in.
                      Acquisition itself lasts until the tone ends
31:24  PRE_AMP        Preamble sample magnitude that the zero-gain start
                      and the data-aided gain error aim at, in interpolant
                      LSBs (half ADC codes)
====== ============== ===================================================

Every field of PRE_CFG resets to 0, so the qualifier is off after reset.

**PRE_SEARCH** bits 11:0 hold WINDOW, the tone search window in blocks of
16 interpolants (0 for no limit, the reset value). The window opens when the
track is armed with PRE_CFG.QUAL_EN set (a rising ENABLE or SECTOR_ARM) and
counts every interpolant of the track while the qualifier searches. When it
closes without a tone, the track raises SYNC_MISS, sets TRK_STATUS.TONE_MISS,
opens the next window and goes on searching, so SYNC_MISS repeats once per
window until a tone is found. TONE_MISS clears when a tone is found and at
the next arming. A track that has found no tone has no position, so it sends
no segment and takes part in no row, and the rows leave without it, as for a
track with no preamble. A track that is disabled inside the window raises no
event. With WINDOW at 0 a track whose preamble never comes stays silent in
its search, so software should set it for every read. The preamble
qualifier chapter gives the count and the cycle in which WINDOW is read.

**SYNC_CFG** and **RESYNC_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
5:0    LEN            Mark length in bits, 1 to 32 (reset 32)
13:8   TOL            Largest accepted Hamming distance
19:16  M              RESYNC_CFG only: a resync mark precedes every M-th
                      codeword, 0 for none
31:20  WINDOW         SYNC_CFG: bits searched after arming, or after the
                      preamble end that FLAG_PRE marks while PRE_CFG.QUAL_EN
                      is set, 0 for no limit. RESYNC_CFG: half-width of the
                      search window in bits
====== ============== ===================================================

A mark of length LEN matches when the last LEN decisions, oldest first,
differ from PATTERN[LEN−1] down to PATTERN[0] in at most TOL places.

**SECTOR_CFG** bits 11:0 hold the number of codewords in a sector, and bits
27:16 the length in bits of the training burst that follows the sync mark.

**SECTOR_CFG2** bits 3:0 hold N, the number of consecutive missed resync marks
that declares loss of sync (reset 4).

**WR_CFG**

====== ============== ===================================================
Bits   Field          Meaning
====== ============== ===================================================
2:0    PRECOMP0       Code of a transition with no transition next to it
5:3    PRECOMP1       Code of a transition followed by one
8:6    PRECOMP2       Code of a transition preceded by one
11:9   PRECOMP3       Code of a transition with transitions on both sides
23:16  PRE_LEN        Written preamble, in units of 4 bits (reset 64,
                      256 bits)
29:24  POST_LEN       Written postamble, in units of 4 bits (reset 40,
                      160 bits)
====== ============== ===================================================

**WR_PERIOD** bits 23:8 hold the write bit period in frames, in the format
of TRK_BIT_PERIOD with bits 7:0 left out, so bits 7:0 read as zero (reset
0x400000, 41.67 Mb/s). A value below 0x200000 acts as 0x200000. The write formatter chapter gives the
precompensation table, the sector layout and the bit timing.

**TRK_LOOP_FREQ** bits 23:0 show the timing loop's current bit period, in the
format of TRK_BIT_PERIOD. **TRK_LOOP_GAIN** shows the gain loop's current
fine gain in bits 9:0 and VGA code in bits 23:16, in the format of AGC_CFG.
Both are copies that the loops update in the track's slot. Each copy
shows the update of the slot that is at its unit's input in cycle c from
cycle c + 2 on, and a read returns the copy of cycle S + 1. The timing recovery and gain chapters give
their values after reset and while the loops are held.

**DET_STAGE_*** and **DET_COMMIT** load the detector's parameter store. The
stage registers hold P1 and P2 (bits 7:0, two's complement, 6 fractional
bits), ADD (bits 7:0, unsigned metric units), WEIGHT (bits 3:0 mantissa,
bits 7:4 shift) and TB0 and TB1 (bits 9:0, two's complement, equalizer
units). A write of context c to DET_COMMIT bits 3:0 copies all six values
into context c and branches 2c and 2c+1 of the track's store in one cycle.
The detector chapter gives the meaning of each value. A commit that meets a
write of the statistics engine to the same context is never lost: the later
of the two wins, and a commit that lands between the two store reads of a
target refresh of that context is kept, moved by the refresh when its taps
are those the refresh read (:doc:`units/stat`, Target refresh).

Global registers
~~~~~~~~~~~~~~~~

============ ==================== ==== ============ ===========================
Offset       Name                 Type Reset        Content
============ ==================== ==== ============ ===========================
0x000        GLB_ID               RO   0x52444301   Block identifier
0x004        GLB_CONFIG           RO   build        Build parameters
0x008        GLB_OUT_CFG          RW   0x40         Output options
0x00C        GLB_IRQ_SUMMARY      RO   0x0          Interrupt summary
0x010        GLB_IRQ_STATUS       W1C  0x0          Global event status
0x014        GLB_IRQ_ENABLE       RW   0x0          Global interrupt enables
0x018        GLB_OVERFLOW_COUNT   RC   0x0          Row discards
0x020        GLB_PPP_CFG          RW   0x0          Post-processor
0x040–0x05C  GLB_PPP_EVENT[0..7]  RW   0x0          Error events
============ ==================== ==== ============ ===========================

GLB_CONFIG holds ``NUM_LANES`` in bits 3:0, ``TRACKS_PER_LANE`` in bits 7:4
and ``FIR_TAPS`` in bits 12:8. GLB_OUT_CFG bits 7:0 hold the skew limit in
bits (reset 64). GLB_IRQ_SUMMARY has bit n set while lane n requests an
interrupt and bit 8 set while an enabled global status bit is set.
GLB_IRQ_STATUS bit 0 is set by every row discard, and GLB_IRQ_ENABLE bit 0
enables it. GLB_IRQ_ENABLE stores bit 0 alone, and its other bits read as
zero. GLB_OVERFLOW_COUNT
counts the discards in 16 bits and saturates at 0xFFFF. A discard in cycle e
sets the bit from cycle e + 1 on, and with GLB_IRQ_ENABLE bit 0 set ``irq`` is
high from cycle e + 2 on. A write that clears either register meets a discard
in cycle S + 1 as a track clear meets its event, so the discard wins, the bit
stays set with ``irq`` high, and the counter reads 1.

GLB_PPP_CFG holds the post-processor's correction threshold in bits 7:0
(metric units), the reliability of corrected bits in bits 11:8 and its enable
in bit 16. GLB_PPP_EVENT[i] holds a signed error event: the flip mask in bits
7:0, the sign of each flip (1 for a decided bit of 1) in bits 15:8 and an
enable in bit 16. Only these bits are stored, and the others read as zero.
Every lane sees the same values from cycle S + 2 of the write on.
:doc:`units/ppp` gives their use.

Servo demodulator
-----------------

The servo demodulator (:doc:`units/servo`) has its own input, output stream
and registers. It shares the clock, the reset, the APB port and ``irq`` with
the read channel.

Servo input and output
~~~~~~~~~~~~~~~~~~~~~~

``servo_sample`` carries one ADC code per clock for the four servo readers in
turn. The sample in the cycle in which ``servo_frame`` is high belongs to head
0, and the next three cycles carry heads 1, 2 and 3, so each head is sampled
at 83.33 MS/s. Cycle 0, the first cycle after reset, carries head 0 until a
``servo_frame`` says otherwise. A ``servo_frame`` in a cycle that is not slot
0 realigns the heads and restarts every enabled head as a new enable does.

``m_servo_*`` is an AXI4-Stream requester with one beat per record and
``m_servo_tlast`` high on every beat. :doc:`units/servo` gives the record
layout, the FIFO in which each head owns two entries, and the round-robin
order. ``m_servo_tvalid`` stays high and the record stays unchanged until
``m_servo_tready`` takes it.

While the block is in reset ``m_servo_tvalid`` is low and servo samples are
ignored. After reset every head is disabled and the FIFO is empty. A head's
ENABLE going low is the servo's only partial reset: from cycle S + 2 of the
write on, the head ignores its samples, makes no record, and returns to its
enable state (SEARCH, no history, D and amplitude from the registers) when
ENABLE rises again. Its records already in the FIFO are still sent, and the
other heads and every register and counter are unchanged.

Servo registers
~~~~~~~~~~~~~~~

The servo registers are block 9 of the address map. They follow the rules of
the per-track registers: a write is applied at the edge that ends cycle
S + 1, and ``pready`` is high in cycle S + 3. A read returns the value the
register held in cycle S + 1. An offset that is not in the table is refused.

The four heads read one servo format, so the format registers, the last
record and the event counters are held once for the block. The track field
(``paddr[13:12]``) selects the head for the registers of scope Head and is
ignored for those of scope Block, which every head's address reaches. A
write to a Block register through any head changes it for all four.

============ ==================== ===== ==== ============ ========================
Offset       Name                 Scope Type Reset        Content
============ ==================== ===== ==== ============ ========================
0x000        SRV_CTRL             Head  RW   0x0          Enable and direction
0x004        SRV_PITCH_INIT       Block RW   0x68         Starting pitch
0x008        SRV_DETECT           Block RW   0x30AC6      Conditioning and
                                                          threshold
0x00C        SRV_AMP_INIT         Block RW   0x200        Starting amplitude
0x010        SRV_FRAME_CFG        Block RW   0xC04        Loss count, LPOS
                                                          erasure
0x014        SRV_PES_K            Head  RW   0xE245       PES gain K
0x018        SRV_PES_R0           Head  RW   0x8000       PES offset R0
0x01C        SRV_SYNC             Block RW   0xE8         LPOS sync pattern
0x020        SRV_STATUS           Head  RO   0x0          State, D, amplitude
0x024        SRV_PITCH            Head  RO   0x0          Tracked pitch P
0x028        SRV_LAST_LO          Block RO   0x0          Last record, bits 31:0
0x02C        SRV_LAST_HI          Block RO   0x0          Bits 63:32 of the
                                                          record of the last
                                                          SRV_LAST_LO read
0x030        SRV_LPOS_WORD        Head  RO   0x0          Last LPOS word
0x034        SRV_IRQ_STATUS       Head  W1C  0x0          Event status
0x038        SRV_IRQ_ENABLE       Head  RW   0x0          Interrupt enables
0x040        SRV_COUNT_FRAMES     Block RC   0x0          Records made
0x044        SRV_COUNT_BAD        Block RC   0x0          Bad frames
0x048        SRV_COUNT_LOSS       Block RC   0x0          Losses of lock
0x04C        SRV_COUNT_WORDS      Block RC   0x0          LPOS words
0x050        SRV_COUNT_ERASED     Block RC   0x0          LPOS words with an
                                                          erased bit
0x054        SRV_COUNT_OVERFLOW   Block RC   0x0          Records dropped
============ ==================== ===== ==== ============ ========================

====================== ======= ============== ====================================
Register               Bits    Field          Meaning
====================== ======= ============== ====================================
SRV_CTRL               0       ENABLE         Head runs
SRV_CTRL               1       REVERSE        Tape runs in reverse, taken when
                                              ENABLE rises
SRV_PITCH_INIT         12:0    PITCH_INIT     Stripe pitch in samples for the
                                              start of SEARCH and the first D
SRV_DETECT             3:0     THR_FRAC       Threshold in sixteenths of the
                                              amplitude (reset 6)
SRV_DETECT             7:4     AMP_DECAY      Amplitude decay shift (reset 12)
SRV_DETECT             11:8    DC_SHIFT       DC loop shift, 0 holds the
                                              estimate at 0 (reset 10)
SRV_DETECT             23:12   THR_MIN        Smallest threshold (reset 48)
SRV_AMP_INIT           11:0    AMP_INIT       Amplitude at enable
SRV_FRAME_CFG          3:0     LOSS_COUNT     Bad frames in a row that end LOCK
SRV_FRAME_CFG          13:8    LPOS_THR       LPOS erasure in 64ths of the pitch
SRV_PES_K              15:0    K              Signed gain
SRV_PES_R0             15:0    R0             Ratio offset, 16 fraction bits
SRV_SYNC               7:0     SYNC           Sync pattern, first bit in bit 7
SRV_STATUS             1:0     STATE          0 disabled, 1 SEARCH, 2 LOCK
SRV_STATUS             3:2     D              Smoothing length in use
SRV_STATUS             4       REVERSE        Direction in use
SRV_STATUS             27:16   AMPLITUDE      Integer part of A
SRV_PITCH              20:0    PITCH          P, 7 fraction bits
SRV_LAST_LO            31:0    RECORD         Bits 31:0 of the last record
SRV_LAST_HI            31:0    RECORD         Bits 63:32 of the held record
SRV_LPOS_WORD          27:0    DATA           Word, first data bit in bit 27
SRV_LPOS_WORD          28      ERASED         A data bit was erased
SRV_LPOS_WORD          29      VALID          A word was found since enable
SRV_IRQ_STATUS/ENABLE  0       LOSS
SRV_IRQ_STATUS/ENABLE  1       WORD
SRV_IRQ_STATUS/ENABLE  2       OVERFLOW
SRV_IRQ_STATUS/ENABLE  3       BAD_FRAME
SRV_COUNT_*            15:0    COUNT          Saturates at 0xFFFF
====================== ======= ============== ====================================

Only the fields above are stored, and other bits read as zero. The last
record is the last one made by any head, whose HEAD field names it. It is
held from the cycle after the record is made, whether the FIFO accepts it or
drops it. A read of SRV_LAST_LO returns bits 31:0 of the record held in
cycle S + 1 and keeps bits 63:32 of the same record for SRV_LAST_HI, which
returns them until the next SRV_LAST_LO read, so the two halves always
belong to one record. Both read 0 until the first record after reset, and SRV_LAST_HI
reads 0 until the first SRV_LAST_LO read. An event counter counts the
events of all four heads, and the status bits of SRV_IRQ_STATUS say which
head raised them.

SRV_LAST and SRV_LPOS_WORD keep their values when a head is disabled.
SRV_STATUS.D is the D of the head's frame logic. The moving sum takes a new
D a few samples later (:doc:`units/servo`, Conditioning), so for those
samples the two differ and the register shows the frame logic's value.
SRV_STATUS.AMPLITUDE follows A with a fixed delay: a window whose last sample
is on ``servo_sample`` in cycle c updates A, and AMPLITUDE, from cycle c + 5
on.

SRV_STATUS and SRV_PITCH of a disabled head read 0, as at reset, from cycle
S + 2 of the write that clears ENABLE until cycle S + 2 of the write that
sets it. A head takes the Block configuration as it stands in each of its
visits, so a write to a Block register while heads run reaches each running
head within four cycles. PITCH_INIT and AMP_INIT only start a head, and the
units of a head take them in different cycles of its first visits, so
software must hold both from the write that sets ENABLE (or the
``servo_frame`` that realigns the heads) until 64 cycles after it.

GLB_IRQ_SUMMARY bit 9 is set while an enabled SRV_IRQ_STATUS bit of any head
is set, and ``irq`` is high from cycle e + 3 on for a servo event in cycle e
whose bit is enabled. GLB_CONFIG bit 16 reads 1, because the block contains
the servo demodulator.
