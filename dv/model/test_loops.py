"""Loop models against the chapters' rules and independent float runs."""

import numpy as np

from rftmodel import agc, eq, loops, plant, regmap, tdet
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
    assert lane.gain_pending[0]["derr"] == [(99, 10), (200, 10)]
