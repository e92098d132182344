Design
======

Rifted-RDC reads 32 tape tracks with eight identical lanes. A lane owns one
datapath of each kind and shares it among four tracks in a four-cycle frame,
so every multiplier, ACS unit and loop filter is paid for once per lane. The
whole block runs on one 333.33 MHz clock. This chapter explains how the lane
is organized and which rules keep tracks apart. The unit chapters give the
arithmetic of each unit bit for bit, and :doc:`interface` gives the ports and
registers.

The frame and the slot-locked pipeline
--------------------------------------

Slot s of every frame belongs to track s of the lane. The AFE delivers that
track's ADC sample in that cycle, so each track is sampled at 83.33 MS/s. The
baud-to-sample ratio ρ of a track is its bit rate divided by 83.33 MHz. The
nominal range is 0.24 to 0.96, and the bit-period register accepts ratios from
0.20 to 0.995 to leave room for speed wander. A track therefore yields at most
one interpolated sample, and so at most one detector step, per frame.

Every stage from the ADC input to the detector's output retiming is
slot-locked. A word at stage n in cycle t belongs to track (t − n) mod 4. Each
word carries a valid bit, its slot and three flags, and the slot field is
carried even when valid is low. A bound checker on every unit output asserts
that the slot advances by one each cycle. Per-track state sits in rings of
four registers that advance every cycle, so a track's state is read and
written only in its own slot. No track-indexed multiplexer is needed for it,
and no track can touch another track's state.

A slot in which the interpolator produces nothing (a skip) carries valid low
down the pipe. Nothing in a lane stalls. The only backpressure is on the
output stream, and the segment rings absorb it.

The front end keeps its output slot order even when the AFE's frame marker
moves. We realign by changing a zero to three cycle delay between the ADC port
and the front end's output. If the front end let its slot counter jump
instead, every ring further down would pair one track's word with another
track's state.

Flags
~~~~~

Saturation, thermal asperity and dropout each set ERASE and FREEZE on the
sample. A frame-marker error sets both on the samples of the affected frame.
Flags of ADC samples that yield no interpolant are ORed into the next
interpolant of the track, so a flag is never lost at a skip. An adaptive
update is frozen when any word that it reads carries FREEZE, so each unit ORs
FREEZE over its own input window. A cycle slip sets SLIP on the interpolant at
which it was reported, and the flag rides with that sample through the
detector to framing.

Lane data flow
--------------

.. code-block:: text

   ADC -> FE -> AGC -> ITR -> EQ -> SOVA -> FRM -> SEGBUF -> OUT -> AXI4-Stream
           \      \
            +------+--> AFE control bus          LREGS <- register port

================== ================ =============================================
Unit               Module           Job
================== ================ =============================================
Front end          ``rft_fe``       DC loop, asymmetry correction, saturation,
                                    thermal-asperity and dropout flags
Gain               ``rft_agc``      Fine gain, AFE control bus
Timing recovery    ``rft_itr``      NCO, cubic Farrow interpolator, skip and
                                    stuff
Equalizer          ``rft_eq``       FIR and its coefficient register file
Detector           ``rft_sova``     Branch metrics, ACS ring, survivor memory,
                                    traceback with reliability, retiming
Framing            ``rft_frm``      Sync and resync search, codeword framing,
                                    parity status
Segment buffer     ``rft_segbuf``   Per-track segment rings
Output             ``rft_out``      Row scheduler and the 64-bit stream
Lane registers     ``rft_lregs``    Per-track registers, counters, interrupts
Shared control     ``rft_ctrl``     Register port, global registers, ``irq``
================== ================ =============================================

``rft_lane`` holds one of each lane unit, and ``rft_rdc`` holds the lanes,
``rft_out`` and ``rft_ctrl``. The preamble qualifier, the tentative detector,
the timing, gain and LMS loops, the statistics engine, the post-processor and
the write formatter are later work. :doc:`known_issues` lists them, and the
register map already holds their registers.

Latency
-------

Each unit's chapter gives its latency exactly. Through the slot-locked part of
the lane they add up as follows, for a word that enters the unit in cycle t.

================== ============================ ==================================
Unit               Latency                      Note
================== ============================ ==================================
Front end          5 cycles plus the delay d    d is 0 to 3 and set by the frame
                                                marker
Gain               1 cycle
Timing recovery    8 cycles                     An interpolant leaves with input
                                                frame f + 2
Equalizer          4 cycles
Detector           8 cycles to the ACS word,    L = 104 steps of the track's own
                   release at step j + L        timeline, whatever its bit rate
Framing            3 cycles
================== ============================ ==================================

The detector's latency L is counted in the track's own steps, so it is the
same number of bits at every bit rate and a track's position in the output
never depends on its lane-mates or on the traceback queue. The job span is
79 steps, and the worst queueing time, three jobs ahead of a track's job,
brings the minimum to 100 steps. L = 104 keeps a margin below the 111 steps
that two blocks per track in the retiming buffer allow.

Track isolation
---------------

A track's output bits must not depend on what its lane-mates carry. The
slot-locked units give this by construction. The shared resources that are
not slot-locked are the traceback engine, register access to internal
memories and the output scheduler, and each acts on a track at a point fixed
by that track's own timeline.

* The traceback engine serves jobs in any order, but a job's start step is
  fixed by the track's step count and its best state is captured when that
  step is written. Decision j of a track is released in the frame in which
  the track writes step j + L, whatever the queue held.
* Register access to a memory waits for a free port cycle and never takes a
  slot from the datapath.
* The output scheduler changes only when segments are sent, never what they
  contain, while the skew stays within the limit.

Memories
--------

Each lane has three memories, all behind the ``rft_ram_1r1w`` wrapper and
described in :doc:`memories`.

================ ================================= ==================================
Memory           Contents                          Ports
================ ================================= ==================================
Survivor         Decisions, Δ, y and flags per      One write and four reads per cycle,
                 track and step                     by banking four ways on the step
Segment ring     Six segments of five beats per     One write and one read per cycle
                 track
Retiming buffer  Two blocks of 32 decisions per     One write and one read per cycle
                 track
================ ================================= ==================================

The survivor memory is built from one-read one-write register files. The
single-port macros cannot serve the traceback's reads of a bank in the cycle
in which the ACS writes it, so the plan's "macros" for the survivor memory are
the register-file kind. The retiming buffer is exactly 4,096 bits, which the
wrapper would keep in flops, so it asks for a macro explicitly.

Corrections to the plan
-----------------------

The specification departs from the architecture plan in these places, each
for the reason given.

* The interpolation phase is not the fractional part of a bit-phase
  accumulator, which is right only at ratio 1. The NCO accumulates strobe
  times in sample units, adding the bit period in samples at each strobe, so
  the fraction of the strobe time is the interpolation phase and no divide is
  needed. The bit-period register therefore holds samples per bit.
* The slip test of a frozen timing loop must not count the drift that the
  frequency register predicts, because the NCO already applies it. During a
  hold the test counts the hold length times a programmed bound on the
  frequency error, and asks framing for a resync mark once that reaches half
  a bit. The bound will be a field of ITR_SLIP when the loop is built.
* A resync mark that began before a slip must not cancel it. Framing accepts
  only a mark that lies wholly after the decision that carries SLIP.
* The skew limit is measured only from tracks whose position comes from a
  found mark, so one track with a false early position cannot time out good
  segments of every other track.
* The post-processor's metric of an error event with bipolar decisions â and
  target-matched errors v is −4A·Σâ_i·v_i minus the energy of the A-scaled
  target response to the ±2 bit changes, not −2·Σâ_i·v_i minus the energy of
  unit flips. With A = 1 and target (1, 0, −1), a noise-free single error has
  −âv = 4 and energy 8, so correcting it gains 8, where the plan's metric
  gave 0 and preferred a correct bit elsewhere.
* A VGA code far from the right one clips every preamble peak or hides the
  signal below the dropout threshold, and the flags then freeze the gain
  loop that would correct it. A non-adaptive range search therefore runs
  before acquisition and steps the VGA code in fixed steps while the preamble
  tone is clipped or weak. Adaptive updates stay frozen on flags.

Reset
-----

The block has one clock domain and one reset. :doc:`interface` gives what the
ports do in reset. Every flop of control state is reset, and memories are
treated as empty after reset because their pointers and valid bits are reset,
not their contents.

Cell budget
-----------

The target is at most 30,000 standard cells per track, excluding SRAM macros,
in ``make synth``. The plan's estimate per lane, which ``make synth``
compares each unit against, is below.

========================================== ==============
Unit                                       Cells per lane
========================================== ==============
Front end and gain                         7,000
Preamble qualifier and timing recovery     12,000
Tentative detector                         4,000
Equalizer                                  9,000
Branch metrics and parameter store         26,000
ACS ring                                   6,000
Traceback, reliability and retiming        9,000
Statistics engine                          15,000
Framing and post-processor                 10,000
Segment buffer, write formatter, registers 13,000
========================================== ==============
