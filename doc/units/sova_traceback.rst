Detector traceback and retiming
===============================

The back half of the detector, ``rft_sova_back``, turns the ACS steps of the
lane's tracks into hard decisions with 4-bit reliabilities. It writes every
step into a survivor memory, and every 32 steps it queues a traceback job for
the track. One traceback engine per lane serves the jobs of all tracks. It
follows the maximum-likelihood path back from the best state of a fixed step
and, along the way, runs competitor tracers that give each bit the smallest
path-metric difference of a competing path that decides it the other way. The
decisions go into a retiming buffer, and decision j of a track leaves in the
track's slot when the track writes step j + L. From the retiming buffer on the
pipeline is slot-locked again.

The front half and the meaning of the decisions, Δ and the best state are in
:doc:`sova`. The traceback with reliability is the soft-output form of the
Viterbi detector that *Correlation-Sensitive Adaptive Sequence Detection*
(Section II-B) allows with its branch metric, and the trellis of the last four
bits follows the state definition of *Channel modeling and detector design for
dynamic mode high density probe storage* (Section III-D).

Ports
-----

TPL is ``TRACKS_PER_LANE``.

==================== ====== ========== ===============================================
Port                 Dir    Width      Description
==================== ====== ========== ===============================================
``acs_valid``        in     1          A step of the track was taken
``acs_track``        in     2          Slot of the word
``acs_dec``          in     16         Decision of state s in bit s
``acs_delta``        in     64         Δ of state s in bits 4s+3 to 4s
``acs_y``            in     8          The step's sample
``acs_flags``        in     4          The step's flags
``acs_best``         in     4          Best state after the step
``acs_restart``      in     1          The track restarts before this word's step
``sova_valid``       out    1          The word carries a decision
``sova_track``       out    2          Slot of the word, also when ``sova_valid`` is
                                       low
``sova_bit``         out    1          Hard decision, 1 for +1
``sova_rel``         out    4          Reliability, 0 (weakest) to 15
``sova_y``           out    8          Sample of the decision's step
``sova_flags``       out    4          Flags of the decision's step
==================== ====== ========== ===============================================

Every output is a register. A word on ``sova_*`` carries the slot of the
``acs_*`` word two cycles earlier, also when ``sova_valid`` is low.

Steps
-----

A track's steps are numbered k = 0, 1, 2, ... from its last restart, so step
0 is the first word with ``acs_valid`` high that the back half receives for
the track after it. Words in slots at or above TPL are ignored. Step k stores
its 16 decisions dec_k[s], its 16 values Δ_k[s], its sample y_k and its flags
f_k, and the ACS word also carries the best state after the step.

State s = {a_k, a_k−1, a_k−2, a_k−3} at step k decides bit a_k = s[3]. Going
back one step from state s leads to the predecessor {s[2:0], dec_k[s]} at step
k − 1. Because each step back shifts the state left by one bit, the state at
step 4g + 3 is exactly the four bits a_4g+3 to a_4g. We call the four steps 4g
to 4g + 3 group g. If a tracer is in state 1011 (binary) at step 43, it
decides a_43 = 1, a_42 = 0, a_41 = 1 and a_40 = 1 without reading anything,
and the decisions of group 10 only tell it where it is at step 39.

Survivor memory
---------------

Each track has room for 128 steps, kept as a circular buffer indexed by k mod
128. The row of a step is 32·t + (k div 4) mod 32 for track t, so one row
holds a group of one track. The memory is split into five arrays that share
this row address.

============== ============== ============================================
Array          Width          Row contents
============== ============== ============================================
Δ bank b       64             Δ_k of step k = 4g + b, state s in bits 4s+3
(b = 0 to 3)                  to 4s
Group array    108            dec, y and flags of the group's four steps.
                              Step 4g + i is in bits 27i+26 to 27i, with
                              dec in bits 15 to 0, y in 23 to 16 and the
                              flags in 26 to 24 of the field
============== ============== ============================================

The ACS writes at most one step per cycle. Its Δ goes into bank k mod 4 in
the cycle in which the word arrives. The decisions, y and flags of steps 4g,
4g + 1 and 4g + 2 wait in a per-track holding register, and the step 4g + 3
writes the whole group row at once. The traceback reads one row of all five
arrays per cycle, which is four steps. The split saves two macros against
storing 91 bits per step in every bank, and a group is always complete when a
job reads it, because every job starts at a step 4g + 3.

Jobs
----

With a merge depth D = 32, a reliability window U = 16 and a block of B = 32
decisions, job n of a track covers decisions j = 32n to 32n + 31. It starts
at step E = 32n + 79 and reads the 80 steps E down to 32n. The job is raised
when the track writes step E, and its start state is acs_best of that word.
The first job of a track is raised at step 79, and from then on a job is
raised at every step k with k mod 32 = 15.

Traceback
---------

Let p_E be the start state. The path follows the survivors back:

.. code-block:: text

   p_k-1 = {p_k[2:0], dec_k[p_k]}      for k = E down to 32n + 1

The hard decision of step j is p_j[3]. The first D = 32 steps (E to E − 31)
only merge the path. At each of the next U + B = 48 steps m (E − 32 down to
32n) a competitor starts at the predecessor that the path did not take, carries
Δ_m[p_m], and follows its own survivors back for up to U = 16 steps, never
below step 32n:

.. code-block:: text

   c_m-1 = {p_m[2:0], ~dec_m[p_m]}
   c_i-1 = {c_i[2:0], dec_i[c_i]}      for i = m − 1 down to m − 15

The competitor of step m covers steps m − 1 down to m − 16. The reliability of
decision j is

.. code-block:: text

   rel_j = min({15} ∪ {Δ_m[p_m] : j+1 ≤ m ≤ j+16, c(m)_j[3] ≠ p_j[3]})

For every decision of the block the 16 competitors of steps j + 1 to j + 16 lie
inside the job, so no decision sees a cut window. The competitors of steps
j + 1 to j + 3 share the path's bits down to step j, so they never lower rel_j,
and a competitor that meets the path follows it from there on. The decision
of step j leaves with its bit p_j[3], rel_j, y_j and f_j.

Example. Suppose the path is in state 0110 at step 50, with dec_50[0110] = 0
and Δ_50[0110] = 5, so it goes to 1100 at step 49 and decides a_46 = 0. The
competitor of step 50 starts in 1101 at step 49 and decides a_46 = 1, so
rel_46 is at most 5. If dec_49[1100] = 1 and dec_49[1101] = 0, the path goes
to 1001 and the competitor to 1010 at step 48, they also differ at a_45, and
rel_45 is at most 5 as well.

Traceback engine
----------------

One engine serves every track of the lane and reads one group per cycle, so a
job takes 20 cycles. The main tracer and the competitors all step through the
same group in the same cycle, so one row read serves every tracer.

The engine keeps every tracer as its state at the top of the current group.
A tracer's bits in group g are its state there, and its state at the top of
group g − 1 follows from four chained lookups in the group's decisions. Each
cycle the engine forms, from the path's state P and the next state {b3, b2,
b1, b0} of the path, the four competitors of the group's steps 4g + 3 to 4g
at the top of group g − 1:

============= ====================================== =========================
Step m        State at step m − 1                    State at step 4g − 1
============= ====================================== =========================
4g + 3        {P[2:0], ~b3}                          after three lookups
4g + 2        {P[1:0], b3, ~b2}                      after two lookups
4g + 1        {P[0], b3, b2, ~b1}                    after one lookup
4g            {b3, b2, b1, ~b0}                      the same
============= ====================================== =========================

Competitors live in four ages of four. A competitor of step 4q + r is
compared in groups q − 1, q − 2 and q − 3 at all four steps and in group
q − 4 at steps 4(q − 4) + 3 down to 4(q − 4) + r, then dropped. A decision of
group g therefore sees 12 + (s + 1) competitors for its step 4g + s, which
together with the 3 − s competitors that cannot differ are the 16 of the rule
above. The four reliabilities of a group come from four trees of 4-bit
minimum over the competitors whose bit differs.

The engine has three stages.

===== ========================================================================
Stage Work
===== ========================================================================
s0    Read the group's row of the survivor memory
s1    Path step, competitor steps and new competitors from the read data.
      Reliabilities of the group from the registered tracers, and the
      group's retiming word
s2    Write the four decisions into the retiming buffer
===== ========================================================================

Jobs wait in one request register per track. When the engine is free, or
reads the last group of its current job, it takes the next waiting track in
round-robin order after the track it served last. A track raises a job at
most once every 32 steps, which is at least 128 cycles, and a job leaves the
engine less than 128 cycles after it was raised, so a track never has two
jobs waiting. At a baud-to-sample ratio ρ on TPL tracks the engine is busy for
20·TPL·ρ of every 128 cycles, which is 62% for four tracks at ρ = 0.995.

Output retiming
---------------

The retiming buffer holds, for each track, the 64 decisions j mod 64, which
are two blocks of 32. Row 16·t + (j div 4) mod 16 holds four decisions, and
decision j is in bits 16i+15 to 16i for i = j mod 4, packed as follows.

===== =========================
Bits  Field
===== =========================
0     Hard decision
4:1   Reliability
12:5  y
15:13 ERASE, FREEZE and SLIP
===== =========================

FLAG_PRE is not stored per step, which keeps a decision at 16 bits and the
buffer at one 64-bit word per four decisions. It marks one step per sector, so
each track keeps a pending-step register instead: a step whose ACS word
carries FLAG_PRE sets it to {1, k mod 128}, and the release of decision j sets
FLAG_PRE on the output word when the register is pending and holds j mod 128,
which also clears it. L = 104 is below 128, so the compare never takes a later
step for the marked one. A restart clears the register, and a second FLAG_PRE
before the release of the first replaces it. The survivor memory stores the
same three flags.

The engine writes one row per cycle while it reads the oldest eight groups of
a job, newest first. Each decision keeps its y and flags, because the
statistics tracker of *Correlation-Sensitive Adaptive Sequence Detection*
(Section III) works on delayed decisions together with their samples, and a
flagged sample must freeze it.

Release rule
~~~~~~~~~~~~

Decision j of a track leaves on ``sova_*`` two cycles after the ACS word of
the track's step j + L, with

.. code-block:: text

   L = 104

The release is therefore in the track's slot, and its latency is a fixed
number of the track's own steps at every bit rate. No other input changes
when a decision leaves, so the job queue, the lane-mates and the engine load
never move a decision of a track.

L is set by the worst time from raising job n at step E = 32n + 79 to the
retiming write of its oldest decision 32n. Cycles count from the ACS word of
step E.

===== ===========================================================================
Cycle Event
===== ===========================================================================
0     Step E is written, the job is raised
1     The job is waiting
61    Worst case: three jobs of other tracks were taken first (cycles 2 to 61)
62-81 The engine reads the job's 20 groups
83    Retiming write of the group holding decisions 32n to 32n + 3
===== ===========================================================================

A track writes at most one step per frame, so step 32n + L comes at least
4·(L − 79) cycles after step E. The release reads the buffer in the cycle of
that word, which must be after cycle 83, so L ≥ 100. We use L = 104, which
leaves 16 cycles for the engine pipeline to grow without changing the rule.
The upper bound is L ≤ 111, because job n + 2 writes the rows of block n and
is raised at step 32n + 143, after decision 32n + 31 has left at step
32n + 31 + L. The memory depth of 128 steps is enough, because the oldest step
of job n is read at most 81 cycles after step E, and step 32n + 128 that
overwrites it comes at least 196 cycles after step E.

Restart, start and end
----------------------

A track restarts under the rule of :doc:`sova`: its slot restarts when
TRK_CTRL.ENABLE was low in any of the four cycles ending with the slot at the
detector input. The front half carries that decision as ``acs_restart`` on the
``acs_*`` word eight cycles later, and the back half applies it there, before
the word's step is taken. A restart sets the track's step count to zero, drops its waiting job
and stops any job of the track in the engine, so nothing of the old run is
written into the retiming buffer from the restart cycle on. The memories are
not cleared. A job never reads a step from before the restart, because job n reads steps 32n
to 32n + 79, and those were all written after it. Decisions of the old run
that had not left are dropped. The other tracks are not affected.

After a restart the first decision leaves with step L, so the first L steps
of a track carry no decision. Decision 0 uses decisions and Δ of the first
steps, whose predecessor bits lie before the restart, exactly as they came
from the ACS. At the end of a stream the last L decisions of a track leave
only as the track writes L more steps, which the postamble provides. A track
that is disabled before then loses them.

Memories
--------

The arrays sit behind ``rft_ram_1r1w`` with FORCE_MACRO set, because with two
tracks a Δ bank is exactly 4,096 bits.

================== ============ ===============================================
Array              Depth ×      Macros at TPL = 4
                   width
================== ============ ===============================================
Δ bank 0 to 3      32·TPL × 64  one fakeregfile_128x64 each
Group array        32·TPL × 108 two fakeregfile_128x64
Retiming buffer    16·TPL × 64  one fakeregfile_64x64
================== ============ ===============================================

The per-track holding registers of the group array (81 bits per track) and
the engine's tracers are flops.

Modules
-------

=================== ==============================================================
Module              Contents
=================== ==============================================================
``rft_sova_back``   Restart decision, step count ring, job raise, release request
``rft_sova_surv``   Δ banks, group array and its holding ring
``rft_sova_tbk``    Job requests, round-robin pick, the three engine stages
``rft_sova_retime`` Retiming buffer and the output word
=================== ==============================================================

``make synth-lane`` reports 3,060 cells for ``rft_sova_back`` at TPL = 4,
against its budget line of 4,000 for traceback, reliability and retiming.

Checks
------

The bound checker ``rft_chk_sova_back`` asserts the following for every
track.

* Each step yields exactly one decision, in order, two cycles after the ACS
  word of step j + L.
* The engine never reads a step that is not yet written or already
  overwritten.
* A job is never raised while the track's previous job still waits.
* The retiming rows of a decision are written before it leaves and are not
  written again until it has left.
* The slot of the input and output words advances by one every cycle.

Verification
------------

The testbench ``tb_sova`` drives either the whole detector or the back half
alone and compares every output word, cycle by cycle, with the model of
:doc:`sova` and this chapter. The comparison covers the valid bit, the slot,
the decision, its reliability, y and flags, so it also checks the release
cycle of every decision. For the back half the testbench plays the ACS words
that the model's front half produced, or random ones. Random decisions keep
competitors apart much longer than a real trellis does, so every step of the
reliability window counts.

========================== ============= ====================================================
Test                       Design        Stimulus
========================== ============= ====================================================
``sova_full``              rft_sova      Four tracks with a step in every frame, two
                                         Euclidean and two with predictors loaded over the
                                         unit register bus, one commit under traffic
``sova_mixed``             rft_sova      Rates from 0.97 to 0.24 steps per frame, flags, a
                                         restart, a track disabled for 3,500 cycles, a
                                         commit under traffic (also with seed 2, and from
                                         random flop contents)
``sova_restart``           rft_sova      One-cycle ENABLE pulses that land 1 to 8 frames
                                         after a job is raised, one of them in the cycle in
                                         which the engine takes the job
``sova_mixed_tpl2``        rft_sova      Two tracks per lane, mixed rates, mode changes
``sova_back_*``            rft_sova_back The ACS words of the scenarios above
``sova_back_random*``      rft_sova_back Random decisions, Δ and best states, four and two
                                         tracks
========================== ============= ====================================================
