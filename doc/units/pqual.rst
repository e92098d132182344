Preamble qualifier
==================

The preamble qualifier (``rft_pqual``) finds the preamble tone on each
track's interpolants, measures its amplitude and phase, and starts the
timing and gain loops from there. It loads the NCO phase (zero-phase start)
and the fine gain (zero-gain start), feeds the loops data-aided errors from
the known preamble pattern until the tone ends, and marks the preamble end
with FLAG_PRE for framing. Each track has its own state, and the unit is slot-locked like
the rest of the lane.

The preamble is the 1100 pattern (``PRE_WORD``) repeated, so its readback is
a tone at a quarter of the bit rate. We look for it on the interpolants
rather than on the gain output. The interpolants come at the nominal bit
period, so the tone takes exactly four of them per period and its in-phase
and quadrature sums need adds only. On the gain output the tone's phase step
per sample would be the reciprocal of the bit period.

Ports
-----

====================== ====== ================ ===========================================
Port                   Dir    Width            Description
====================== ====== ================ ===========================================
``itr_valid``          in     1                Interpolant word, as it leaves ``rft_itr``
``itr_track``          in     SLOT_W
``itr_sample``         in     X_W              Interpolant, LSB = half an ADC code
``itr_flags``          in     FLAG_W
``itr_freq_state``     in     TPL·PERIOD_W     Loop bit period per track
``agc_gain_state``     in     TPL·32           Fine gain (9:0) and VGA code (23:16) per track
``lregs_trk_ctrl``     in     TPL·32           TRK_CTRL per track (ENABLE)
``lregs_pre_cfg``      in     TPL·32           PRE_CFG per track
``lregs_pre_search``   in     TPL·32           PRE_SEARCH per track (WINDOW)
``lregs_sector_arm``   in     TPL              SECTOR_ARM pulse per track
``pqual_search``       out    TPL              Armed, no preamble found yet
``pqual_acq``          out    TPL              Acquisition
``pqual_lock``         out    TPL              Tracking after acquisition
``pqual_gain_load``    out    TPL              One-cycle pulse, load ``pqual_gain``
``pqual_gain``         out    TPL·FGAIN_W      Fine gain of the zero-gain start
``pqual_gerr_valid``   out    1                Data-aided gain error word
``pqual_gerr_track``   out    SLOT_W
``pqual_gerr``         out    GERR_W           Gain error, signed
``pqual_terr_valid``   out    1                Data-aided timing error word
``pqual_terr_track``   out    SLOT_W
``pqual_terr``         out    TERR_W           Timing error, signed
``pqual_terr_freeze``  out    1                The error is frozen
``pqual_step_valid``   out    TPL              One-cycle pulse, zero-phase step
``pqual_step``         out    ADJ_W            Step in units of 2^−21 samples, signed
``pqual_pre_mark``     out    TPL              Set FLAG_PRE on the next interpolant
``pqual_miss``         out    TPL              One-cycle pulse, the tone search window
                                               closed without a tone
``pqual_tone_miss``    out    TPL              TRK_STATUS.TONE_MISS
====================== ====== ================ ===========================================

GERR_W is 11 and TERR_W is 12. Every output is a register and is zero in
reset.

States
------

Each track is in one of four states. ``pqual_search``, ``pqual_acq`` and
``pqual_lock`` show SEARCH, ACQ and LOCK.

======== ==================================================================
State    Meaning
======== ==================================================================
OFF      PRE_CFG.QUAL_EN or TRK_CTRL.ENABLE is low
SEARCH   Armed, looking for the tone
ACQ      Tone found, loops in acquisition with data-aided errors
LOCK     Loops tracking with decision-directed errors, until the next arm
======== ==================================================================

The qualifier visits a track's state once per frame, in the cycle in which
the track's slot is at its input (``itr_track``), whether or not that cycle
carries a valid interpolant. In that visit it reads ENABLE and PRE_CFG of
the slot. ENABLE or QUAL_EN low puts the track in OFF. A track is armed in
the first visit in which it is enabled with QUAL_EN high, and in the first
visit after a SECTOR_ARM pulse (a pulse in the visit's own cycle waits for
the next visit). Arming enters SEARCH with cleared counters from any state,
and an interpolant in the arming visit is the first one counted.

Tone search
-----------

In SEARCH the track's valid interpolants are taken in blocks of 16. Within
a block, j = 0 to 15 numbers the interpolants and x_j is the interpolant.

.. code-block:: text

   I = sum(x_j for j % 4 == 0) - sum(x_j for j % 4 == 2)
   Q = sum(x_j for j % 4 == 1) - sum(x_j for j % 4 == 3)
   E = sum(|x_j|)
   M = max(|I|, |Q|) + ((3 * min(|I|, |Q|)) >> 3)

A block qualifies when 2·M ≥ E, M ≥ 2·PRE_AMP, M > 0 and no interpolant of
the block carries FREEZE. For a tone x_j = A·sin(π·j/2 + ψ) we get I = 8A·sin ψ
and Q = 8A·cos ψ, so M is 8A to 8.55A and M/E is at least 0.69. A random
pattern gives about 0.3. The blocks of a row must also keep their phase.
Each qualifying block's sector s (below) is kept, and a qualifying block
whose s differs from the previous qualifying block's by more than one
(modulo 16) starts a new row as its first block. A tone drifts by less than
a sector per block at 1% offset, while random data that happens to pass the
amplitude test jumps about. The tone is found at the end of the NBLK-th
qualifying block in a row (NBLK = PRE_CFG.DET_BLOCKS + 1), and a block that
does not qualify restarts the count. The I, Q and M of that last block are
the measurement, so it must also be even:

.. code-block:: text

   H = sum(|x_j| for j in 0 to 3)
   P = max(|x_j|)
   even = 3·E ≤ 16·H ≤ 5·E  and  64·P ≤ 9·E

A steady tone has H = E/4 whatever its phase, because the first four
interpolants span one period, and P at most E/8, which it reaches when the
strobes sit on the tone's peaks and zero crossings. A last block that is not
even leaves the count as it is, so the next qualifying block in phase is
tested as the last block again. This costs one block whenever it applies.

The test is there for the block in which the preamble starts. After
silence that block qualifies on its tone part alone, because the silence
adds little to E, and with NBLK = 1 it would be the measurement. Its M then
lacks the silent interpolants and carries the tone's first transition,
which comes out well above the tone's sample magnitude because no earlier
transition cancels part of it. The zero-gain start from such a block can be
several times too high, enough for the gain loop to step the VGA up and clip
the ADC. Silence in the head lowers
H, and when the tone's first transition falls in the head and makes up for
it, that transition fails the test on P. A block with one silent
interpolant at its start can still pass, and its zero-gain start comes out
up to about 7% higher than a whole block's. With NBLK of 2 or more the last
block follows a qualifying block and lies in the tone, so there the test
hardly ever applies.

The acquisition tests with DET_BLOCKS = 0 and 40 to 86 bits of silence
before every preamble (``make test TESTS="itr_acq_silence_1
itr_acq_silence_2 itr_acq_silence_3 itr_acq_silence_4"``) check that the
zero-gain start stays within 20% and that every track locks by bit 150.
Their zero-gain starts came out between 1.0% low and 3.9% high, and their
latest timing lock was at bit 127. At the top level, pre_straddle_50_l1 and
pre_straddle_80_l1 (``make test TESTS="pre_straddle_50_l1
pre_straddle_80_l1"``, 16 sectors on the reference channel after 40 to 85
bits of silence) acquire every sector.

The test itr_acq_nodata (``make test TESTS=itr_acq_nodata``, random data
only on two tracks) fails on any tone found in random data, which the
phase rule keeps from happening.

Every interpolant of the track in ACQ gets an index n. The detection takes
the last interpolant of the measured block as n = 16·NBLK − 1, so the next
interpolant has n = 16·NBLK.

Search window
~~~~~~~~~~~~~

PRE_SEARCH.WINDOW bounds the search in blocks. Each block that ends in
SEARCH without finding the tone counts, and the block whose count reaches
WINDOW closes the window: the qualifier sends ``pqual_miss`` for the track,
sets its TONE_MISS, clears the count and goes on searching, so the next
window starts with the next interpolant. A window therefore closes after
exactly 16·WINDOW interpolants of the search, counted from the arming or
from the last close. The block that finds the tone never closes a window,
even when it is the WINDOW-th. Detection clears the count and TONE_MISS,
and arming clears both. TONE_MISS is kept while the track is in OFF, so
software can still read it after it has disabled the track, but the count
is cleared there, and a track in OFF raises no miss. WINDOW = 0 never closes
a window. A window that is lowered below the count closes at the next block.

For example, with WINDOW = 2 at 80 Mb/s (about one interpolant per frame)
the first miss comes 32 interpolants, about 33 frames, after arming and
repeats every 32 bits while no tone is found.

Framing raises SYNC_MISS for each ``pqual_miss`` (see :doc:`frm`). The lane
routes ``pqual_tone_miss`` to TRK_STATUS bit 9. The acquisition tests
(``make test TESTS=itr_acq_nodata``) set a window on three tracks and check
every close against the count of interpolants, two of them on silent tracks,
one of which is disabled for 100 frames.

Zero-phase and zero-gain start
------------------------------

We want the strobes at the tone phases 45°, 135°, 225° and 315°, where the
ideal samples are ±a with a = A/√2 and the Mueller-Muller error has no
pattern noise. The tone phase ψ = atan2(I, Q) is rounded to a sector
s of 22.5° (a quarter of a bit) from the signs of I and Q and the folded
sector b of atan(abs(I) / abs(Q)).

.. code-block:: text

   b = (256*|I| > 51*|Q|) + (256*|I| > 171*|Q|)
     + (171*|I| >= 256*|Q|) + (51*|I| >= 256*|Q|)
   s = b            if I >= 0 and Q >= 0
       8 - b        if I >= 0 and Q < 0
       8 + b        if I < 0 and Q < 0
       (16 - b) % 16 otherwise
   k = (18 - s) % 4                             # 0 to 3, k = 2 - s mod 4
   m = ((s + k - 2) >> 2) % 4
   step = (k * T) >> 2

Here 51/256 and 171/256 stand for tan 11.25° and tan 33.75°, T is the
track's ``itr_freq_state`` (see Timing for the cycle), and ``>>`` is an arithmetic
shift. The step delays the strobes by k/4 bit and is sent on ``pqual_step``
for the track. It leaves a phase error of at most 1/8 bit plus the drift
since the measurement, which the acquisition loop removes. We only step
forward because the NCO's history reaches back about one sample, so a
backward step of a quarter bit at a low rate would lose a strobe and shift
the pattern. A forward step of up to 3/4 bit stays below the NCO's position
limit for every bit period up to 4.57 samples (ratio 0.219).

After the step, the interpolant with index n lies at the tone phase
π/4 + (n + m)·π/2, so its known preamble value is

.. code-block:: text

   d(n) = +1 if (n + m) % 4 in (0, 1) else -1

which is the 1100 pattern starting at position m.

The fine gain of the zero-gain start scales the measured sample magnitude to
PRE_AMP. With g0 the track's fine gain (``agc_gain_state`` bits 9:0) at the
detection and e the position of the leading one of M,

.. code-block:: text

   f    = (M << 5 >> e) - 32                    # next five bits of M, truncated
   R[f] = round(95846 / (32 + f))               # 2995 down to 1521, halves up
   gain = min(1023, (g0 * PRE_AMP * R[f]) >> (e + 8))

The constant 95846 is 8·1.034·√2·2^13 rounded: 8 from the block sum, 1.034
for the mean bias of M, √2 from the tone amplitude to the sample magnitude.
M measures the tone's fundamental, while the samples at the 45° points also
carry the third harmonic of the 1100 pattern, which bit-rate sampling folds
onto the fundamental. The zero-gain start therefore differs from PRE_AMP by
the harmonic's share as well as by the ±3.4% of M and the up to 3% of the
truncated mantissa. On the Lorentzian channel of the acquisition tests
(PW50 of 1.6 bits) it came out between 1.9% low and 8.6% high (``make test
TESTS="itr_acq_1 itr_acq_2 itr_acq_3 itr_acq_nodata itr_acq_tracks3"``),
and the data-aided gain error removes the rest.

The detection puts the track in ACQ and sends both loads, the step first
and the gain two cycles later (see Timing).

Acquisition
-----------

In ACQ every valid interpolant with n ≥ 16·NBLK + 4 yields a data-aided
error word in its own slot. The first four after the detection are skipped,
because they were strobed before the step took effect. Acquisition lasts
until the tone ends (see Preamble end), so the data-aided errors carry the
loops over the whole preamble and the decision-directed errors never see
the tone.

.. code-block:: text

   fine = pulled or n >= 16 * NBLK + 4 * ACQ_LEN     # see End of the coarse gear
   terr_full = d(n-1) * x(n) - d(n) * x(n-1)
   terr = terr_full         if not fine                          # coarse gear
          terr_full / 4     otherwise, rounded half to even     # fine gear
   terr_freeze = FREEZE of x(n) or of x(n-1)
   gerr_full = d(n) * x(n) - PRE_AMP
   gerr = gerr_full         if not fine                          # coarse gear
          gerr_full / 4     otherwise, rounded half to even     # fine gear
                                                  # GERR_W bits, not sent if x(n) has FREEZE

``terr`` is positive when the strobes are early and ``gerr`` is positive when
the signal is too large. Both fit their widths (TERR_W = 12, GERR_W = 11)
for every 10-bit interpolant.

The timing error word of interpolant n leaves in its own visit. The gain
error of interpolant n is held back and leaves in the visit of the track's
third valid interpolant after it (n + 3), and only if that interpolant
neither ends acquisition nor comes after its end. The interpolant that ends
acquisition discards the gain errors still held, those of n − 1 to n − 3.
The reason is that the first bits of the sync mark change the
intersymbol interference of the last preamble bits. On the channel of the
loop tests the last two preamble samples come out larger than the tone's
and mark bit 0 much smaller, and with ACQ_SHIFT = 10 those three words
would move the gain right before the handover. The timing errors are not
held back, because three more frames of delay would slow the timing loop,
and the last words' timing errors move the strobes by only a small fraction
of a bit.
A held gain error therefore always leaves together with a timing error
word of the same track. ``>>`` is an arithmetic shift.

The fine gear divides the timing error by four, which quarters both the
proportional and the integral gain of the timing loop once the loops have
pulled in. The reason is the interpolator's timing ripple at 80 Mb/s. The
alias of the tone's third harmonic (see below) also moves the point where
the data-aided timing error is zero, by up to ±0.008 bit in a 16-bit mean,
and at ±1% offset this repeats every 20 to 33 bits. A loop fast enough to
follow it moves F by about the ripple's slope, 0.1 to 0.2% of the period.
With PRE_AMP = 148 (the reference channel of ``make test
TESTS="lock_ref80 lock_ref80_s2 lock_ref80_s3"``, 80 Mb/s and −1%) the
loop's gains are 2.5 times those of the loop tests, and a half of the error
still lets T_f wander past the lock rule's 0.1%, so the fine gear takes a
quarter. The division rounds half to even like the gain error's, because a
floor would offset the strobes by 1.5 LSBs of the full error, 0.008 bit at
a PRE_AMP of 60.

The fine gear divides the gain error by four. At 80 Mb/s the sample
magnitude of the tone ripples with the interpolator's phase μ, by about
±2.6% on the channel of the loop tests, mostly from the alias of the tone's
third harmonic (at 0.72 cycles per sample, above half the sample rate). The
ripple repeats every 20 to 33 bits at ±1% offset. At the coarse gain
(ACQ_SHIFT = 10 and a PRE_AMP near 60, about 6% of the error per word) the
gain loop, with the three held words and the pipeline in its path, is
about six bits late and so amplifies a ripple of that period. Divided by
four, the loop's time constant is about 70 bits, and the gain hardly
follows the ripple or the noise. The division rounds half to even, because
a floor would leave the loop 1.5 LSBs of PRE_AMP high. The coarse gear keeps
the full error, so the zero-gain start and a ±6 dB step still pull in at
full speed. :doc:`../known_issues` gives the lock bits that ``make lock``
measures.

The interpolant that ends acquisition yields no error word. The track then
goes to LOCK.

End of the coarse gear
~~~~~~~~~~~~~~~~~~~~~~

The coarse gear ends as soon as the loops have pulled in, and at the latest
at n = 16·NBLK + 4·ACQ_LEN. The pull-in test runs on blocks of 16
interpolants in ACQ, n = 16j to 16j + 15, like the blocks of the search.
Each block sums the quarter errors of its error words, terr_full / 4 and
gerr_full / 4 rounded half to even as the fine gear sends them, and the
first interpolant of the next block judges it.

.. code-block:: text

   pulled_in = no interpolant x(n) of the block that yields an error word
               carries FREEZE
               and |sum of terr_full / 4| <= PRE_AMP >> 1
               and |sum of gerr_full / 4| <= PRE_AMP >> 2
   pulled    = two blocks in a row were pulled in

Only the FREEZE of x(n) itself counts, not the FREEZE of x(n−1) that the
timing word also carries. A word's errors count in the block of its
interpolant n, and its gear is the one in force at n, so the gain errors
held back over the gear change still leave in the coarse gear. ``pulled``
takes effect from the judging interpolant on and stays set until the track
is armed again. The first block judged is the one in which the
error words begin (n = 16·NBLK + 4 on), so it holds 12 error words. With
NBLK = 2 the fine gear can therefore start at n = 64 at the earliest.

On the tone the data-aided timing error grows by about π·PRE_AMP per bit of
phase error, so the timing limit is a mean phase error of about 0.04 bit,
and the gain limit a mean gain error of 1/16. A frequency error that the
integral path has not yet taken holds the phase off by the error over the
proportional gain, so the timing limit also bounds the frequency error that
the fine gear is left with. A block that straddles a dropout fails, so a
flagged stretch keeps the coarse gear on.

The test is there because the coarse gear must not run into the bits on
which the lock is judged. The coarse loop follows the noise and the μ
ripple, and a DC offset adds a ripple of the tone's period (every other
timing error carries ±2 times the offset, every gain error ±1 times). With
PRE_AMP = 148 at 80 Mb/s a fixed ACQ_LEN of 24 ends the coarse gear between
bits 133 and 148 of the preamble, where T_f can sit up to 0.15% and the
sample magnitude 5% off, and the fine gear has too few bits left to bring
them back before bit 150. Ended on pull-in, the coarse gear leaves the fine
gear most of the preamble, and ACQ_LEN only bounds it when the errors never
settle. In hardware the two sums use the I and Q fields of the state word,
which the search no longer needs in ACQ.

Preamble end
------------

A track leaves ACQ at the first interpolant at which the tone is gone. The
test is made on every valid interpolant with n ≥ 16·NBLK + 20 (16 bits after
the first error word) that does not carry FREEZE:

.. code-block:: text

   gone = d(n) * x(n) < (PRE_AMP >> 2)

On the preamble the gain loop holds d(n)·x(n) near PRE_AMP, and the noise of
the loop tests is far below three quarters of it. After the last preamble bit
the readback follows the sync mark, and the first bit that departs from the
1100 pattern pulls d(n)·x(n) below zero or close to it. With the tests' sync
mark (0xB4D28E5A, first bit sent first) the second mark bit departs, and the
intersymbol interference of that bit already pulls the first mark bit's
sample below the threshold, so the test fires on mark bit 0 or 1.

When no interpolant is gone up to n = LEN + 16, that interpolant ends
acquisition instead. The preamble cannot last that long after the first
qualifying block, so this only happens when the tone fades without a clean
end, and the mark is then not exact.

After a DA lock the pattern position (n + m) mod 4 of every interpolant
equals the preamble bit index mod 4, because the preamble starts with the
first bit of PRE_WORD = 1100. The last preamble bit therefore has position
(LEN − 1) mod 4, and the four bits after the preamble have the positions
LEN, LEN + 1, LEN + 2 and LEN + 3, mod 4. The qualifier uses this to place
the mark exactly, whatever mark bit the test fired on:

.. code-block:: text

   mark on interpolant n + 1 when
       acquisition has ended at interpolant n or earlier (gone or the limit),
       no mark was sent since arming, and
       (n + m) % 4 == (LEN + 3) % 4,  or  acquisition ended on the limit at n

FLAG_PRE therefore goes on the fifth interpolant after the last preamble bit
(the mark's bit 4) whenever the test fires within the first four bits after
the preamble, which holds for every sync mark whose first four bits differ
from 1, 1, 0, 0 in at least one place. The qualifier also keeps counting n
in LOCK, so the mark can follow acquisition by up to three interpolants.
Because the rule looks at the tone's end and not at its start, it does not
depend on when the tone was found. A late detection after a VGA step in the
search, or after a dropout over the start of the preamble, gives the same
mark. The framing chapter gives the count that framing starts from the mark.

A flagged interpolant (FREEZE) is never taken as the tone's end, so a
dropout that covers the preamble end moves the test, and the mark, to the
first unflagged interpolant after it. A dropout inside the preamble whose
first samples reach the qualifier without FREEZE (the dropout detector needs
a few samples) can end acquisition early and put the mark inside the
preamble.

The qualifier drives ``pqual_pre_mark`` for the track, and the timing recovery
ORs FLAG_PRE into the track's next interpolant. There is at most one mark
per arming, and none when the track is re-armed first.

Timing
------

Take the visit of a slot in cycle c, with the interpolant (if any) at the
input in that cycle.

================================ =========================================
Output                           Cycle
================================ =========================================
Error words of the interpolant   c + 1, with ``itr_track`` of cycle c
``pqual_pre_mark`` of the slot   c + 1
State levels of the slot         c + 4
``pqual_step_valid``, step       c + 4, with T read in cycle c + 3
``pqual_miss``, TONE_MISS        c + 4, with WINDOW read in cycle c + 3
``pqual_gain_load``, gain        c + 6, with g0 read in cycle c + 3
================================ =========================================

The mark rises after the interpolant that precedes the marked one and falls
after the next valid interpolant of the track, which is the one that carries
FLAG_PRE. ``pqual_step`` and the track's ``pqual_gain`` keep their
values between pulses, and ``pqual_step`` only has a meaning in a cycle with
a step pulse.

Implementation
--------------

The per-track counters, the pattern position, the last interpolant, the
window count and the end, mark and TONE_MISS bits sit in one packed state
word per track, and four copies of
it form a ring aligned with the interpolant's slot. The block sums
are closed over the three cycles after the 16th interpolant, and the sector,
step and gain are formed in the cycles after that, which the next
interpolant of the track never reaches before. In ACQ the pull-in sums take
a word's quarter errors one cycle later, as the state word passes from the
first ring entry to the second, which keeps the PRE_AMP path short. The
reciprocal table R is a 32-entry constant.
