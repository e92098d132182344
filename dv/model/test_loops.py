"""Loop models against the chapters' rules and independent float runs."""

import numpy as np

from rftmodel import agc, eq, frm, itr, loops, plant, pqual, regmap, tdet
from rftmodel.fe import FLAG_ERASE, FLAG_FREEZE


def ideal(bits, target):
    a = 2 * np.asarray(bits) - 1
    padded = np.concatenate([[-1, -1], a])
    return [int(target[0] * padded[k + 2] + target[1] * padded[k + 1] + target[2] * padded[k])
            for k in range(len(a))]


# tentative detector

def test_tdet_chapter_example():
    track = tdet.TentativeTrack()
    track.step(30, 0, (32, 0, 0), (32, 0, 0))
    assert track.metrics == [3844, 3844, 4, 4]
    # every tie goes to p0, whose survivor is zero
    assert track.survivors == [0, 1, 0, 1]


def test_tdet_noise_free_decisions_and_ideal_values():
    rng = np.random.default_rng(7)
    target = (40, 12, -20)
    bits = rng.integers(0, 2, 600)
    y = ideal(bits, target)
    words = tdet.tdet_track(y, [0] * len(y), target)
    assert len(words) == len(y) - tdet.FILL
    for index, (bit, old_y, s, flags) in enumerate(words):
        step = index + tdet.FILL - tdet.DELAY
        assert step == index + 2
        assert bit == bits[step]
        assert old_y == y[step]
        assert s == y[step]
        assert flags == 0


def test_tdet_decides_through_noise_like_a_float_viterbi():
    rng = np.random.default_rng(8)
    target = (40, 20, -10)
    bits = rng.integers(0, 2, 3000)
    y = [int(np.clip(round(value + 9 * rng.standard_normal()), -128, 127))
         for value in ideal(bits, target)]
    words = tdet.tdet_track(y, [0] * len(y), target)
    decided = np.array([word[0] for word in words])
    errors = np.count_nonzero(decided != bits[2:2 + len(decided)])
    assert errors < 15


def test_tdet_freeze_covers_eleven_words():
    target = (40, 0, 0)
    bits = [index % 3 == 0 for index in range(80)]
    y = ideal(bits, target)
    flags = [0] * len(y)
    flags[40] = FLAG_FREEZE | FLAG_ERASE
    words = tdet.tdet_track(y, flags, target)
    frozen = [index + tdet.FILL for index, word in enumerate(words) if word[3] & FLAG_FREEZE]
    assert frozen == list(range(40, 51))
    erased = [index + 2 for index, word in enumerate(words) if word[3] & FLAG_ERASE]
    assert erased == [40]


# equalizer LMS

def channel(bits, pw50, noise, rng):
    samples = plant.read_back(bits, pw50, 0.0, noise, rng)
    return [int(np.clip(round(value), -512, 511)) for value in 160.0 * samples]


def lms_run(z, coefs, bits, target, step, freeze_at=()):
    truth = ideal(bits, target)
    delay = len(coefs) // 2
    flags = [FLAG_FREEZE if index in freeze_at else 0 for index in range(len(z))]

    def errors(j, _y):
        if j < delay:
            return None
        return truth[j - delay], False

    return eq.lms_track(z, flags, coefs, errors, step)


def least_squares_coefs(z, bits, target, taps):
    coefs, _ = plant.design_equalizer(np.array(z, dtype=float) / 2.0,
                                      np.asarray(bits), np.array(target, dtype=float), taps)
    return [int(np.clip(round(256 * value), -512, 511)) for value in coefs]


def test_lms_constraints_hold():
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, 4000)
    z = channel(bits, 2.0, 0.01, rng)
    start = [0] * 10
    start[4], start[5], start[6] = -40, 256, 30
    _, trace = lms_run(z, start, bits, (40, 20, -10), 2)
    for coefs in trace:
        assert coefs[5] == 256
        assert coefs[4] - coefs[6] == -70
    assert trace[-1] != trace[0]


def constrained_coefs(z, bits, target, start):
    """Least-squares FIR with the main tap and the pair difference of start."""
    taps = len(start)
    main = taps // 2
    samples = np.array(z, dtype=float) / 2.0
    wanted = np.array(ideal(bits, target), dtype=float)
    rows = len(samples) - taps
    matrix = np.stack([samples[index:index + rows] for index in range(taps)][::-1], axis=1)
    goal = wanted[taps - 1 - main:taps - 1 - main + rows]
    fixed_main = start[main] / 256.0
    difference = (start[main - 1] - start[main + 1]) / 256.0
    goal = goal - matrix[:, main] * fixed_main - matrix[:, main - 1] * difference
    free = [index for index in range(taps) if index not in (main - 1, main, main + 1)]
    columns = np.column_stack([matrix[:, free], matrix[:, main - 1] + matrix[:, main + 1]])
    solution, *_ = np.linalg.lstsq(columns, goal, rcond=None)
    coefs = list(start)
    for index, value in zip(free, solution[:-1]):
        coefs[index] = int(round(256 * value))
    coefs[main + 1] = int(round(256 * solution[-1]))
    coefs[main - 1] = coefs[main + 1] + start[main - 1] - start[main + 1]
    return coefs


def test_lms_converges_from_a_detuned_start():
    """From the design for the wrong PW50 to the error of the best design
    that keeps the constrained taps, within 2,000 steps at STEP = 0."""
    rng = np.random.default_rng(12)
    target = (40, 0, -40)
    bits = rng.integers(0, 2, 12000)
    z = channel(bits, 2.0, 0.02, rng)
    wrong_z = channel(bits[:4000], 1.4, 0.02, rng)
    wrong = least_squares_coefs(wrong_z, bits[:4000], target, 10)
    best = constrained_coefs(z[:4000], bits[:4000], target, wrong)
    truth = np.array(ideal(bits, target))

    def mse(ys, lo, hi):
        residual = np.array(ys[lo:hi]) - truth[lo - 5:hi - 5]
        return float(np.mean(residual ** 2))

    everything = range(len(z))
    fixed_best, _ = lms_run(z, best, bits, target, 0, freeze_at=everything)
    fixed_wrong, _ = lms_run(z, wrong, bits, target, 0, freeze_at=everything)
    adapted, trace = lms_run(z, wrong, bits, target, 0)
    assert all(coefs[5] == wrong[5] for coefs in trace)
    assert all(coefs[4] - coefs[6] == wrong[4] - wrong[6] for coefs in trace)
    reference = mse(fixed_best, 2000, 12000)
    assert mse(fixed_wrong, 2000, 12000) > 1.5 * reference
    assert mse(adapted, 2000, 12000) < 1.1 * reference + 1.0


def test_lms_skips_frozen_regressors():
    rng = np.random.default_rng(13)
    bits = rng.integers(0, 2, 600)
    z = channel(bits, 2.0, 0.01, rng)
    start = [0] * 10
    start[5] = 256
    _, trace = lms_run(z, start, bits, (40, 20, -10), 0, freeze_at=range(len(z)))
    assert all(coefs == start for coefs in trace)


def test_coefficient_write_clears_the_pair_fraction():
    accumulators = [0] * 10
    accumulators[4] = (3 << 10) + 517
    accumulators[6] = (-2 << 10) + 517
    eq.write_coefficient(accumulators, 4, 7)
    assert accumulators[4] == 7 << 10
    assert accumulators[6] == -2 << 10


def test_lms_update_rounding_and_range():
    accumulators = [0] * 10
    regressor = [(index + 1, 0) for index in range(10)]
    eq.lms_update(accumulators, regressor, 100, 1)
    q = 31
    for index in (0, 1, 2, 3, 7, 8, 9):
        assert accumulators[index] == (q * (index + 1) + 1) >> 1
    assert accumulators[5] == 0
    pair = (q * 5 + q * 7 + 2) >> 2
    assert accumulators[4] == accumulators[6] == pair
    accumulators = [eq.ACC_HIGH] * 10
    eq.lms_update(accumulators, regressor, 5, 0)
    assert accumulators == [eq.ACC_HIGH] * 10


# gain loop, weak tentative words

def test_err_min_drops_words_below_sixteen_times_the_field():
    assert agc.tentative_gain_error(40, 31, 0, FLAG_FREEZE, 2) is None
    assert agc.tentative_gain_error(40, 32, 0, FLAG_FREEZE, 2) == 8
    assert agc.tentative_gain_error(-40, -32, 0, FLAG_FREEZE, 2) == 8
    assert agc.tentative_gain_error(-20, -31, 0, FLAG_FREEZE, 2) is None
    assert agc.tentative_gain_error(10, 47, 0, FLAG_FREEZE, 3) is None
    assert agc.tentative_gain_error(50, 48, 0, FLAG_FREEZE, 3) == 2
    # ERR_MIN = 0 keeps every word with s != 0, and s = 0 never counts
    assert agc.tentative_gain_error(3, 1, 0, FLAG_FREEZE, 0) == 2
    assert agc.tentative_gain_error(3, 0, 0, FLAG_FREEZE, 0) is None
    assert agc.tentative_gain_error(90, 80, FLAG_FREEZE, FLAG_FREEZE, 1) is None


def test_err_min_is_read_in_the_cycle_the_word_arrives():
    image = regmap.TrackRegisters(10)
    field_lsb, _ = agc.ERR_MIN
    image.write(100, regmap.AGC_LOOP, 2 << field_lsb)
    image.write(200, regmap.AGC_LOOP, 0)
    lane = loops.LoopLane(1, 10, lambda slot: image, lambda slot: ([], []), lambda slot: [],
                          lambda slot: [])
    for cycle in (99, 100, 199, 200):
        lane._tentative_gain_word(0, tdet.TentativeWord(cycle, 0, True, 1, 30, 20, 0))
    assert [(cycle, error) for cycle, error, _ in lane.gain_words[0]] == \
        [(99, 10), (100, None), (199, None), (200, 10)]


# preamble qualifier

def test_tone_sector_follows_the_angle():
    """s is atan2(I, Q) rounded to 22.5 degrees, away from the sector edges."""
    for step in range(360 * 4):
        angle = step / 4.0
        edge = (angle / 22.5 + 0.5) % 1.0
        if edge < 0.01 or edge > 0.99:
            continue
        i = round(4000 * np.sin(np.radians(angle)))
        q = round(4000 * np.cos(np.radians(angle)))
        assert pqual.tone_sector(i, q) == round(angle / 22.5) % 16, angle


def test_zero_phase_step_moves_the_strobes_to_the_45_degree_points():
    """A tone sampled at phase psi has its sector s, and the step of k
    quarter bits with the pattern position m puts interpolant n at
    pi/4 + (n + m) pi/2 within one sector."""
    period = 0x400000
    for sector in range(16):
        psi = np.radians(22.5 * sector)
        block = [round(100 * np.sin(np.pi * j / 2 + psi)) for j in range(16)]
        i, q, _, _ = pqual.block_sums(block)
        step, m = pqual.zero_phase(i, q, period)
        k = step * 4 // period
        assert step == (k * period) >> 2 and 0 <= k <= 3
        # phase of interpolant n after the step, in quarter bits of the tone
        for n in range(16, 24):
            after = np.degrees(np.pi * (n + k / 4.0) / 2 + psi) % 360
            want = (45 + 90 * (n + m)) % 360
            assert min(abs(after - want), 360 - abs(after - want)) <= 11.25 + 1e-9


def test_zero_gain_scales_the_tone_to_pre_amp():
    """The zero-gain start against the float formula. The truncated mantissa
    of M makes it up to 1/32 high."""
    for magnitude in (40, 100, 257, 511, 1000, 3000, 8191):
        for pre_amp in (60, 128):
            for gain in (128, 256, 400):
                want = gain * pre_amp * 8 * 1.034 * np.sqrt(2) / magnitude
                got = pqual.zero_gain(magnitude, gain, pre_amp)
                if want >= 1023:
                    assert got == 1023
                else:
                    assert want * 0.999 - 1 <= got <= want * 33 / 32 + 1, (magnitude, pre_amp, gain)


# timing loop

def test_hold_test_slips_after_497_frozen_words_at_bound_66():
    slip_cfg = 66 << itr.SLIP_BOUND_LSB
    loop_cfg = 1 | (4 << itr.KP_ACQ) | (1 << itr.KI_ACQ)
    state = itr.LoopState()
    state.frame(loop_cfg, slip_cfg, 0x400000, True, None, False)
    slips = [state.frame(loop_cfg, slip_cfg, 0x400000, False, (100, True, True), False)[2]
             for _ in range(600)]
    assert slips.index(True) == 496
    state.frame(loop_cfg, slip_cfg, 0x400000, False, (0, False, True), False)
    assert not any(state.frame(loop_cfg, slip_cfg, 0x400000, False, (100, True, True), False)[2]
                   for _ in range(60))


def test_loop_gains_scale_the_error_by_their_shifts():
    loop_cfg = 1 | (4 << itr.KP_ACQ) | (1 << itr.KI_ACQ) | (12 << itr.KP_TRK) | (10 << itr.KI_TRK)
    for acq, kp, ki in ((True, 4, 1), (False, 12, 10)):
        state = itr.LoopState()
        state.frame(loop_cfg, 0, 0x400000, True, None, False)
        period, p, slip = state.frame(loop_cfg, 0, 0x400000, False, (-37, False, acq), False)
        assert (period, slip) == (0x400000, False)
        assert p == (-37 << 16) >> kp
        assert state.frequency == (0x400000 << 8) + ((-37 << 16) >> ki)
        period, p, _ = state.frame(loop_cfg, 0, 0x400000, False, None, False)
        assert period == state.frequency >> 8 and p == 0


# gain loop

def test_gain_chapter_example_of_a_vga_step():
    """G = 0x2_7F80 with a tentative error of -3 at TRK_SHIFT = 10 goes to
    0x2_8040, steps V by 16 and halves G LAT frames later."""
    config = agc.GainLoopConfig(True, 8, 10, 3, 0, 0, False)
    track = agc.GainTrack(gain=0x27F80, vga=128)
    track.slot(config, False, False, False, False, False, None, -3, None)
    assert (track.gain, track.vga, track.hold) == (0x28040, 144, 3 + 96)
    for _ in range(3):
        track.slot(config, False, False, False, False, False, None, None, None)
    assert track.gain == 0x14020 and track.direction == 0


def gain_steps(start, errors, acq, shift=8, latency=3):
    """Run a track's slots from G = start on a list of errors; returns the
    slots in which V moved and the (G, V) after each slot."""
    config = agc.GainLoopConfig(True, shift, shift, latency, 0, 0, False)
    track = agc.GainTrack(gain=start, vga=128)
    trace = []
    for error in errors:
        track.slot(config, False, acq, False, False, False, error if acq else None,
                   None if acq else error, None)
        trace.append((track.gain, track.vga))
    moves = [index for index in range(1, len(trace)) if trace[index][1] != trace[index - 1][1]]
    return moves, trace


def test_gain_window_edges_are_2_5_and_0_625():
    assert gain_steps(5 * 2 ** 15 - 1, [0] * 4, False)[0] == []
    assert gain_steps(5 * 2 ** 15 - 256, [-1], False)[1][0] == (5 * 2 ** 15, 144)
    assert gain_steps(5 * 2 ** 13, [0] * 4, False)[0] == []
    assert gain_steps(5 * 2 ** 13 + 255, [1], False)[1][0] == (5 * 2 ** 13 - 1, 112)


def test_gain_window_hysteresis_steps_a_needed_gain_near_an_edge_once():
    """A loop that needs a gain near an edge or beyond it steps the code once
    and then stays, and one that needs a gain well inside never steps: the
    errors push the total gain to the needed one."""
    for needed, steps in ((2.0, 0), (2.6, 1), (0.5, 1), (3.2, 1), (0.7, 0), (0.6, 1)):
        config = agc.GainLoopConfig(True, 10, 10, 3, 0, 0, False)
        track = agc.GainTrack(gain=1 << 16, vga=128)
        moves = 0
        for _ in range(4000):
            total = track.gain / 65536.0 * 2.0 ** ((track.vga - 128) / 16.0)
            error = int(round(64 * (total / needed - 1.0)))
            vga = track.vga
            track.slot(config, False, True, False, False, False, error, None, None)
            moves += track.vga != vga
        assert moves == steps, needed
        total = track.gain / 65536.0 * 2.0 ** ((track.vga - 128) / 16.0)
        assert abs(total / needed - 1.0) < 0.03


def test_gain_step_in_acquisition_settles_in_four_frames():
    config = agc.GainLoopConfig(True, 8, 8, 5, 0, 0, False)
    for acq, settle in ((True, 4), (False, 96)):
        track = agc.GainTrack(gain=5 * 2 ** 15, vga=128)
        track.slot(config, False, acq, False, False, False, None, None, None)
        assert (track.vga, track.hold, track.short) == (144, 5 + settle, acq)
        # the correction lands LAT frames after the step, in either mode,
        # also when the mode changes meanwhile
        for slot in range(1, 5 + settle + 1):
            track.slot(config, False, not acq, False, False, False, 0, 0, None)
            assert (track.direction == 0) == (slot >= 5), (acq, slot)
        assert track.hold == 0 and track.gain == 5 * 2 ** 14


SYNC = 0xB4D28E5A


def qualifier_run(bits, flags, length=256, acq_len=32, pre_amp=60, blocks=2, gains=None):
    """Interpolants of value pre_amp times each bit (+1 or -1), as the
    strobes at the 45-degree points give them. Returns the index of the
    interpolant that carries FLAG_PRE, the errors by index and the states,
    and fills gains with (index, gain error) of every gain error word."""
    config = pqual.PreambleConfig(True, length, blocks, acq_len, pre_amp)
    track = pqual.QualifierTrack()
    track.arm()
    marked = None
    mark_next = False
    errors = {}
    states = []
    for index, (bit, flag) in enumerate(zip(bits, flags)):
        if mark_next:
            marked = index if marked is None else marked
            mark_next = False
        out = track.interpolant(pre_amp * bit, flag, config)
        if out.terr is not None:
            errors[index] = out.terr[0]
        if out.gerr is not None and gains is not None:
            assert out.terr is not None
            gains.append((index, out.gerr))
        mark_next = mark_next or out.mark_after
        states.append(track.state)
    return marked, errors, states


def sector_bits(lead, length, rng):
    """lead random bits, the 1100 preamble, the sync mark (first bit sent
    first) and random data, as +1 and -1."""
    preamble = [1 if b % 4 in (0, 1) else -1 for b in range(length)]
    sync = [1 if SYNC >> (31 - b) & 1 else -1 for b in range(32)]
    return (list(2 * rng.integers(0, 2, lead) - 1) + preamble + sync
            + list(2 * rng.integers(0, 2, 200) - 1))


def test_flag_pre_lands_on_mark_bit_4_wherever_the_tone_starts():
    rng = np.random.default_rng(21)
    for lead in range(0, 24):
        for length in (256, 254, 160):
            bits = sector_bits(lead, length, rng)
            marked, _, states = qualifier_run(bits, [0] * len(bits), length)
            assert marked == lead + length + 4, (lead, length, marked)
            assert states[lead + length + 1] == pqual.LOCK
            assert states[lead + length - 1] == pqual.ACQ


def test_flag_pre_after_a_late_detection():
    """A dropout over the first 80 preamble bits, flagged, delays the tone's
    detection, and a weak stretch inside it with no flag does too."""
    rng = np.random.default_rng(22)
    for lead in (3, 10):
        bits = sector_bits(lead, 256, rng)
        flags = [FLAG_FREEZE if lead <= index < lead + 80 else 0 for index in range(len(bits))]
        marked, errors, _ = qualifier_run(bits, flags)
        assert marked == lead + 256 + 4
        assert min(errors) >= lead + 80


def test_acquisition_ends_on_the_limit_when_the_tone_does_not():
    """A preamble that runs on past LEN + 16 interpolants after the first
    qualifying block: the interpolant n = LEN + 16 ends acquisition and the
    next one is marked."""
    bits = [1 if b % 4 in (0, 1) else -1 for b in range(600)]
    marked, errors, states = qualifier_run(bits, [0] * len(bits), 256)
    assert states.index(pqual.LOCK) == 256 + 16
    assert max(errors) == 256 + 15
    assert marked == 256 + 17


def test_fine_gear_quarters_the_timing_error():
    """From n = 16 NBLK + 4 ACQ_LEN on, terr is a quarter of the full error,
    rounded half to even. The samples are 1/6 above PRE_AMP, so no block
    passes the pull-in test and ACQ_LEN ends the coarse gear."""
    rng = np.random.default_rng(23)
    bits = sector_bits(0, 256, rng)
    values = [int(70 * bit + rng.integers(-9, 10)) for bit in bits]
    config = pqual.PreambleConfig(True, 256, 2, 32, 60)
    track = pqual.QualifierTrack()
    track.arm()
    for n, value in enumerate(values[:250]):
        out = track.interpolant(value, 0, config)
        if out.terr is None:
            assert n < 36 or n >= 250
            continue
        full = pqual.preamble_value(n - 1, 0) * value - pqual.preamble_value(n, 0) * values[n - 1]
        quarter, rest = divmod(full, 4)
        if rest == 3 or (rest == 2 and quarter % 2):
            quarter += 1
        assert out.terr[0] == (full if n < 160 else quarter), n


def gain_errors(values, flags, acq_len=32):
    """(n, gain error) of every gain error word of a run that starts with its
    first search block, NBLK = 2 and PRE_AMP = 60."""
    config = pqual.PreambleConfig(True, 256, 2, acq_len, 60)
    track = pqual.QualifierTrack()
    track.arm()
    sent = []
    for index, (value, flag) in enumerate(zip(values, flags)):
        out = track.interpolant(value, flag, config)
        if out.gerr is not None:
            sent.append((index - pqual.GAIN_HOLD, out.gerr))
    return sent


def test_coarse_gear_ends_after_two_pulled_in_blocks():
    """Samples one LSB above PRE_AMP on the tone: the timing errors are zero
    and the gain errors 1, a quarter rounds to 0. The blocks of n = 36 to 47
    and 48 to 63 pass, so the fine gear starts at n = 64, long before
    16 NBLK + 4 ACQ_LEN = 160."""
    bits = [1 if b % 4 in (0, 1) else -1 for b in range(200)]
    sent = gain_errors([61 * bit for bit in bits], [0] * len(bits))
    assert sent and sent[0][0] == 36
    for n, error in sent:
        assert error == (1 if n < 64 else 0), n


def test_a_flagged_or_large_block_keeps_the_coarse_gear():
    """A FREEZE in the block of n = 48 to 63 fails it, so the next two blocks
    end the coarse gear at n = 96. Gain errors of 10 (a quarter sum of 32
    over a block, above PRE_AMP / 4 = 15) never pass, and ACQ_LEN ends the
    coarse gear at n = 160."""
    bits = [1 if b % 4 in (0, 1) else -1 for b in range(200)]
    flags = [FLAG_FREEZE if n == 50 else 0 for n in range(len(bits))]
    sent = gain_errors([61 * bit for bit in bits], flags)
    assert 50 not in dict(sent)
    for n, error in sent:
        assert error == (1 if n < 96 else 0), n
    sent = gain_errors([70 * bit for bit in bits], [0] * len(bits))
    for n, error in sent:
        assert error == (10 if n < 160 else 2), n


def test_dd_on_waits_for_the_marked_tentative_word():
    """Set after reset, cleared while the qualifier searches or acquires,
    set again by the first valid tentative word with FLAG_PRE."""
    image = regmap.TrackRegisters(10)
    lane = loops.LoopLane(1, 10, lambda slot: image, lambda slot: ([], []), lambda slot: [],
                          lambda slot: [])
    states = lane.qual_state[0]
    states.set(100, pqual.SEARCH)
    states.set(200, pqual.ACQ)
    states.set(300, pqual.LOCK)
    bits = {0: (True, -1)}

    def word(cycle, flags=0, valid=True):
        return lane._dd_on(bits, 0, cycle, tdet.TentativeWord(cycle, 0, valid, 1, 30, 20, flags))

    assert word(50)
    assert not word(320)
    assert not word(330, loops.FLAG_PRE, valid=False)
    assert word(340, loops.FLAG_PRE)
    assert word(350)
    # a search between two words clears it, even with no word inside
    states.set(400, pqual.SEARCH)
    states.set(404, pqual.LOCK)
    assert not word(420)


# framing from the preamble mark

def framing_run(bits, pre_index, window, corrupt=None, qualifier=True):
    """Decisions of a sector after arming, FLAG_PRE on decision pre_index and
    every fourth bit of the mark inverted from decision corrupt on; returns
    the decision indices of SYNC_FOUND and SYNC_MISS."""
    values = {regmap.SYNC_PATTERN: SYNC, regmap.SYNC_CFG: (window << 20) | (2 << 8) | 32,
              regmap.SECTOR_CFG: 4, regmap.RESYNC_CFG: 32}
    track = frm.FramingTrack()
    track.arm(qualifier)
    found, missed = [], []
    for index, bit in enumerate(bits):
        if corrupt is not None and 0 <= index - corrupt < 32 and index % 4 == 0:
            bit = 1 - bit
        flags = frm.FLAG_PRE if index == pre_index else 0
        _, events = track.slot((bit, 0, flags), lambda offset: values.get(offset, 0))
        if frm.EVT_SYNC_FOUND in events:
            found.append(index)
        if frm.EVT_SYNC_MISS in events:
            missed.append(index)
    return found, missed


def test_flag_pre_restarts_the_sync_count_at_five():
    preamble = [1 if b % 4 in (0, 1) else 0 for b in range(100)]
    sync = [SYNC >> (31 - b) & 1 for b in range(32)]
    bits = preamble + sync + [0, 1] * 80
    last = len(preamble) + 31
    assert framing_run(bits, len(preamble) + 4, 0) == ([last], [])
    assert framing_run(bits, len(preamble) + 4, 140) == ([last], [])
    # a missed mark flywheels WINDOW - LEN_S after the mark's last bit
    assert framing_run(bits, len(preamble) + 4, 140, corrupt=len(preamble)) == ([], [last + 108])
    # with the qualifier on, WINDOW = LEN_S flywheels from the mark's last
    # bit; with it off the window counts from arming and closes on the
    # preamble, 32 decisions after arming
    assert framing_run(bits, len(preamble) + 4, 32) == ([last], [])
    assert framing_run(bits, len(preamble) + 4, 32, corrupt=len(preamble)) == ([], [last])
    assert framing_run(bits, len(preamble) + 4, 32, corrupt=len(preamble),
                       qualifier=False) == ([], [31])
    # a qualifier that never marks keeps the search open
    assert framing_run(bits, None, 32, corrupt=len(preamble)) == ([], [])


def test_gain_error_waits_three_interpolants_and_drops_the_last_three():
    rng = np.random.default_rng(24)
    lead = 5
    bits = sector_bits(lead, 256, rng)
    # gain errors of 4 to 10, too large for the pull-in test
    values = [bit * (64 + index % 7) for index, bit in enumerate(bits)]
    config = pqual.PreambleConfig(True, 256, 2, 32, 60)
    track = pqual.QualifierTrack()
    track.arm()
    sent = []
    first = None
    end = None
    for index, value in enumerate(values):
        out = track.interpolant(value, 0, config)
        if out.terr is not None and first is None:
            first = index
        if out.gerr is not None:
            sent.append((index, out.gerr))
        if end is None and track.state == pqual.LOCK:
            end = index
    # gain error of interpolant i = d(i) x(i) - PRE_AMP, sent with i + 3, and
    # a quarter of it, rounded half to even, from the fine gear on
    assert [index for index, _ in sent] == list(range(first + 3, end))
    first_n = 16 * 2 + 4
    fine_n = 16 * 2 + 4 * 32
    for index, error in sent:
        full = abs(values[index - 3]) - 60
        if first_n + index - 3 - first >= fine_n:
            # Python's round() also takes halves to even
            full = round(full / 4)
        assert error == full


def test_search_window_closes_every_16_window_interpolants():
    config = pqual.PreambleConfig(True, 256, 1, 24, 60)
    track = pqual.QualifierTrack()
    track.arm()
    rng = np.random.default_rng(9)
    misses = [index for index in range(200)
              if track.interpolant(int(rng.integers(-3, 4)), 0, config, window=2).miss]
    assert misses == [31, 63, 95, 127, 159, 191]

    # a window lowered below the count closes at the next block, and 0 never closes
    track.arm()
    closes = [track.interpolant(0, 0, config, window=5 if index < 64 else 2).miss
              for index in range(96)]
    assert [index for index, miss in enumerate(closes) if miss] == [79]
    track.arm()
    assert not any(track.interpolant(0, 0, config, window=0).miss for _ in range(400))


def test_search_window_count_restarts_at_detection_and_at_arming():
    config = pqual.PreambleConfig(True, 256, 1, 24, 60)
    track = pqual.QualifierTrack()
    track.arm()
    tone = [60 if index % 4 in (0, 1) else -60 for index in range(16)]
    quiet = [0] * 16
    outs = [track.interpolant(x, 0, config, window=2) for x in quiet + tone]
    assert not any(out.miss for out in outs) and outs[-1].detection is not None
    assert track.window_count == 0
    track.arm()
    outs = [track.interpolant(x, 0, config, window=2) for x in quiet * 2]
    assert [index for index, out in enumerate(outs) if out.miss] == [31]


def test_framing_sends_a_window_miss_on_the_next_word_of_the_track():
    registers = regmap.TrackRegisters(10)
    registers.write(0, regmap.PRE_CFG, 1)
    registers.write(0, regmap.TRK_CTRL, 1)
    registers.write(600, regmap.TRK_CTRL, 0)
    words = [loops.Word(cycle, 0, cycle % 8 == 0, (1, 7, 0), 0) for cycle in range(0, 800, 4)]
    misses = [101, 102 + 4 * 10, 598]
    framing = frm.Framing(1, lambda slot: registers, lambda slot: [], lambda slot: misses)
    _, events = framing.run(words)
    # the third stage of a word from cycle t acts in t + 2 on pulses before
    # it, and the word leaves in t + 3; a miss that meets a disabled track is lost
    assert events[0] == [(103, frm.EVT_SYNC_MISS), (147, frm.EVT_SYNC_MISS)]


def test_framing_holds_a_window_miss_a_frame_behind_its_own_sync_event():
    registers = regmap.TrackRegisters(10)
    for offset, value in ((regmap.SYNC_PATTERN, SYNC), (regmap.SYNC_CFG, (2 << 8) | 32),
                          (regmap.SECTOR_CFG, 4), (regmap.RESYNC_CFG, 32), (regmap.TRK_CTRL, 1)):
        registers.write(0, offset, value)
    bits = [0, 1] * 20 + [SYNC >> (31 - b) & 1 for b in range(32)] + [0, 1] * 20
    # word 0 arms the track, word k carries decision k - 1
    words = [loops.Word(0, 0, True, (0, 7, 0), 0)]
    words += [loops.Word(4 * (k + 1), 0, True, (bit, 7, 0), 0) for k, bit in enumerate(bits)]
    last = 4 * 72
    framing = frm.Framing(1, lambda slot: registers, lambda slot: [],
                          lambda slot: [last + 1])
    _, events = framing.run(words)
    assert events[0] == [(last + 3, frm.EVT_SYNC_FOUND), (last + 7, frm.EVT_SYNC_MISS)]
