Equalizer
=========

The equalizer (``rft_eq``) is a ``FIR_TAPS``-tap FIR filter at the baud rate.
It filters each track's interpolants with that track's own coefficients and
hands the result to the detector as an 8-bit sample in ADC codes. One set of
``FIR_TAPS`` multipliers serves all tracks of the lane. Each track's delay
line and coefficient set sit in rings of four entries that advance with the
words, so a multiplier always sees the line and the coefficients of the word
it works on without any track multiplexer. The LMS update is later work, and
EQ_CFG has no effect yet.

Ports
-----

==================== ====== ========== ============================================
Port                 Dir    Width      Description
==================== ====== ========== ============================================
``itr_valid``        in     1          Interpolant word
``itr_track``        in     2
``itr_sample``       in     10         Interpolant, LSB = half an ADC code
``itr_flags``        in     3
``lregs_trk_ctrl``   in     32·TPL     TRK_CTRL per track (ENABLE)
``lregs_eq_cfg``     in     32·TPL     EQ_CFG per track, not used yet
``lregs_ureg_req``   in     1          Unit register bus request, one cycle
``lregs_ureg_write`` in     1          Write when high, read when low
``lregs_ureg_track`` in     2          Track slot of the access
``lregs_ureg_addr``  in     12         Offset in the track's register block
``lregs_ureg_wdata`` in     32         Write data
``eq_reg_ack``       out    1          Access done, one cycle
``eq_reg_rdata``     out    32         Read data, valid with the ack
``eq_valid``         out    1          Equalized word
``eq_track``         out    2
``eq_y``             out    8          Equalized sample, LSB = one ADC code
``eq_flags``         out    3
==================== ====== ========== ============================================

Every output is a register and is zero while the unit is in reset.

Filter
------

Let z_k be the k-th valid interpolant of a track (10 bits, two's complement,
half-code units) and c_i the track's coefficient i (``COEF_W`` = 10 bits,
two's complement, 8 fractional bits, range −2 to 511/256). With N =
``FIR_TAPS`` and the main tap M = floor(N/2), the output for z_k is

.. code-block:: text

   acc_k = sum(c_i * z_(k-i) for i in 0 .. N-1)
   y_k   = sat((acc_k + 2^8) >> 9, 8)

where ``>>`` is an arithmetic shift (floor) and ``sat(a, 8)`` clamps to −128
to 127. The sum is exact (it needs at most 24 bits). The shift by 9 takes
away the coefficients' 8 fractional bits and the half-code unit of the
interpolant, so with the reset coefficients (c_M = 1.0, all others zero)
y_k is the interpolant rounded to ADC codes, and an interpolant that equals
an ADC sample gives back that ADC code. A half code rounds up, for example
z = 3 gives y = 2 and z = −3 gives y = −1.

Only valid words enter the delay line, and each valid input word yields
exactly one valid output word. An invalid input word leaves the line alone
and yields an invalid output word with y and flags zero. The flags of an
invalid word are ignored, because the interpolator has already carried them
into its next valid word.

The output flags of y_k are ERASE and SLIP of z_(k−M), the sample at the main
tap, and FREEZE is the OR of FREEZE over z_k to z_(k−N+1), the whole span
that a coefficient update will read.

Latency
~~~~~~~

An input word in cycle c leaves in cycle c + 4 with its own slot. As the main
tap lags the newest tap by M words, y_k belongs to the channel sample of
z_(k−M), which is M valid words of the track plus four cycles behind the
input.

=============== ===================================================
Stage           Work
=============== ===================================================
input           Shift the word into its track's delay line
1               N products, summed in pairs
2               Pair sums added in groups of four
3               Group sums added, rounded and saturated
=============== ===================================================

Per-track state, reset and enable
---------------------------------

A track's delay line holds its last N valid interpolants with their flags.
It is zero after reset, and every invalid word of the track clears it while
the track is disabled (ENABLE low in the cycle the word enters), so a track
that is enabled starts from a zero line with zero flags. A valid word is
always filtered, even with ENABLE low, so the interpolants still in flight
when a track is disabled keep their outputs. The first M outputs after
enabling therefore have the flags of zero entries at the main tap.

The coefficients are configuration and survive disabling. After reset every
track has c_M = 0x100 and all other coefficients zero.

Coefficient access
------------------

The coefficients are read and written over the lane's unit register bus as
FIR_COEF[i] at offset 0x100 + 4i of the track's block, for i below N. The
value sits in bits 9:0, and reads return zero in bits 31:10. The equalizer
answers every request with an offset from 0x100 to 0x13F, and ignores the
others, which belong to other units. A write to an index at or above N is
acknowledged and changes nothing, and a read of one returns zero, although
the register block refuses such offsets before they reach the unit.

An access is served in the track's own slot, which is the first cycle after
the request in which the track's word (valid or not) is at the equalizer
input. A write applies from that word on, so that word and every later word
of the track use the new coefficient, and the words before it use the old
one. A read returns the coefficient that that word uses. ``eq_reg_ack`` and
``eq_reg_rdata`` follow one cycle after the serving slot, which is two to
five cycles after the request. The datapath never waits for an access, and
an access never changes a word other than through the new coefficient.

The unit holds one access at a time. The register block issues a new
request only after the ack of the previous one, at the earliest in the cycle
of that ack.

After reset the unit serves no access until the slot field of its input has
advanced by one in four consecutive cycles. The pipelines ahead of the
equalizer reset their slot fields to zero, so they repeat a slot for a few
cycles after reset, and the rings are matched to tracks by that field. An
access served earlier could land in another track's entry. An access in the
first cycles after reset is therefore acknowledged later, at most one frame
after the upstream pipeline has filled.
