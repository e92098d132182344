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
word carries a valid bit, its slot and four flags, and the slot field is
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
FREEZE over its own input window: the Farrow taps, the FIR span and the LMS
regressor, the Mueller-Muller pair, the tentative detector's window and the
statistics engine's three-sample vector. A cycle slip sets SLIP on the
interpolant at which it was reported, and the preamble qualifier sets PRE on
the interpolant at which it declares the preamble's end. Both flags ride with
their sample through the detector to framing. The detector's back half does
not store PRE per step. It keeps one pending step number per track and puts
PRE back on the decision of that step, so the retiming buffer stays one
64-bit word per four decisions.

Lane data flow
--------------

.. code-block:: text

   ADC -> FE -> AGC -> ITR -> EQ -> SOVA -> FRM -> PPP -> SEGBUF -> OUT -> AXI4-Stream
           |      ^      ^  |     |                |
           |      |      |  |     +--> TDET --+    +--> STAT --> SOVA parameters, target
           |      |      |  |                 |
           |      +------+--+-----------------+  (tentative decisions for the loops)
           |      |      |
           |      +-- PQUAL (preamble: zero-phase and zero-gain start, data-aided errors)
           +------+--> AFE control bus
   write streams -> WFMT -> writer bus            LREGS <- register port

================== ================ =============================================
Unit               Module           Job
================== ================ =============================================
Front end          ``rft_fe``       DC loop with offset hysteresis, asymmetry
                                    correction, saturation, thermal-asperity and
                                    dropout flags
Gain               ``rft_agc``      Fine gain, gain loop, VGA steps and range
                                    search, AFE control bus
Preamble qualifier ``rft_pqual``    Tone search, zero-phase and zero-gain start,
                                    data-aided errors, preamble end
Timing recovery    ``rft_itr``      NCO, cubic Farrow interpolator, skip and
                                    stuff, Mueller-Muller loop, slip tests
Tentative detector ``rft_tdet``     4-state decisions and ideal values for the
                                    timing, gain and LMS loops
Equalizer          ``rft_eq``       FIR, constrained LMS, coefficient register
                                    file
Detector           ``rft_sova``     Branch metrics, ACS ring, survivor memory,
                                    traceback with reliability, retiming
Statistics engine  ``rft_stat``     Target adaptation, context statistics,
                                    shared solver, parameter store writes
Framing            ``rft_frm``      Sync and resync search, codeword framing,
                                    loss of sync, training bits
Post-processor     ``rft_ppp``      Parity check, signed error-event correlator,
                                    correction
Segment buffer     ``rft_segbuf``   Per-track segment rings
Write formatter    ``rft_wfmt``     Sector format, parity, precompensation,
                                    writer bus
Output             ``rft_out``      Row scheduler and the 64-bit stream
Lane registers     ``rft_lregs``    Per-track registers, counters, interrupts
Shared control     ``rft_ctrl``     Register port, global registers, ``irq``
================== ================ =============================================

``rft_lane`` holds one of each lane unit, and ``rft_rdc`` holds the lanes,
``rft_out`` and ``rft_ctrl``. Every adaptive loop and the statistics engine,
post-processor and write formatter leave reset disabled by their register
fields, so software enables them once the track's registers are set.

Unit interfaces
~~~~~~~~~~~~~~~

The units of a lane meet through a few shared words. Their exact timing is in
the chapters of their producers.

====================== ================== ==========================================
Signals                Producer           Meaning
====================== ================== ==========================================
``stat_target``        ``rft_stat``       Per track {T2, T1, T0} in DET_TARGET
                                          format, read by the detector, tentative
                                          detector and post-processor
``tdet_*``             ``rft_tdet``       y, ideal value s, decided bit and flags
                                          of step k − 8, four cycles after the
                                          equalizer word of step k
``pqual_*``            ``rft_pqual``      Search, acquisition and lock levels,
                                          zero-gain start and data-aided timing
                                          and gain errors
``frm_y``,             ``rft_frm``        y of each decision, and the known
``frm_train*``,                           training bit inside a burst at a found
``frm_hold``                              position, or a hold at a flywheeled one
``stat_ps_*``          ``rft_stat``       One context's parameters and both branch
                                          constants, committed in one cycle
``ppp_*``              ``rft_ppp``        Framing word after parity correction
``*_event``            every unit         Event bits of one track for the counters
====================== ================== ==========================================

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
Tentative detector 4 cycles, step k − 8         Decisions of step k leave with the
                                                equalizer word of step k + 8
Framing            3 cycles
Post-processor     4 cycles, decision k + 68    Enabled: decision k leaves with
                                                decision k + 68 of its track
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
not slot-locked are the traceback engine, the statistics solver and moments
memory, register access to internal memories and the output scheduler, and
each acts on a track at a point fixed by that track's own timeline.

* The traceback engine serves jobs in any order, but a job's start step is
  fixed by the track's step count and its best state is captured when that
  step is written. Decision j of a track is released in the frame in which
  the track writes step j + L, whatever the queue held.
* The statistics solver serves each track in its own slot once every 28
  frames, in a fixed turn of 7 frames per slot, from a pending register that
  holds the track's newest updated context, so the refresh of a track's parameters falls at the same point of
  its bit stream whatever its lane-mates do. The moments memory is addressed
  by track and context, and each track reads and writes it only in its own
  slot.
* Register access to a memory waits for a free port cycle and never takes a
  slot from the datapath.
* The output scheduler changes only when segments are sent, never what they
  contain, while the skew stays within the limit.

Memories
--------

Each lane has five memories, all behind the ``rft_ram_1r1w`` wrapper and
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
Moments          224 bits of statistics and count   One write and one read per cycle
                 per context, 64 contexts
Codeword delay   The post-processor's held          One write and one read per cycle
                 decisions of each track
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
  a bit. The bound is ITR_SLIP bits 27:16.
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
* The flag word has a fourth bit, PRE, so that the preamble's end reaches
  framing in step with the decisions. A count of interpolants would need the
  qualifier and framing to agree on a start point across the detector's
  latency.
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
in ``make synth``. Each unit has a line of cells per lane in
``syn/budget.tsv``, which ``make synth`` compares it against. The lines follow
the first estimate of each unit, except for three. The traceback's units
take about 3,100 cells in ``make synth``, because the retiming buffer is a
macro, so its line holds 4,000, and cells of its estimate go to framing and
the post-processor (2,500, for the codeword delay and the energy ring) and
to the register line (2,000, for the stored fields of the loop, statistics
and write registers). The servo demodulator sits outside the lanes, so its
line counts the whole block.

========================================== ==============
Unit                                       Cells per lane
========================================== ==============
Front end and gain                         7,000
Preamble qualifier and timing recovery     12,000
Tentative detector                         4,000
Equalizer                                  9,000
Branch metrics and parameter store         26,000
ACS ring                                   6,000
Traceback, reliability and retiming        4,000
Statistics engine                          15,000
Framing and post-processor                 12,500
Segment buffer, write formatter, registers 15,000
Servo demodulator (whole block)            15,000
========================================== ==============
