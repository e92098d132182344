"""The floating-point statistics engine against the chapter's examples and
independent computations."""

import math
import os

import numpy as np

from rftmodel import floatdet, regmap, stat

TARGET = (40, 12, -8)


def registers(stat_cfg, det_target=TARGET, det_cfg=0x582):
    track = regmap.TrackRegisters(10)
    track.write(0, regmap.DET_CFG, det_cfg)
    track.write(0, regmap.DET_TARGET, sum((value & 0xFF) << (8 * i)
                                          for i, value in enumerate(det_target)))
    track.write(0, regmap.STAT_CFG, stat_cfg)
    track.write(0, regmap.TRK_CTRL, 1)
    return track


def cfg(ctx_en=1, tgt_en=0, k=10, mu=10, min_count=8):
    return ctx_en | (tgt_en << 1) | (k << 4) | (mu << 8) | (min_count << 12)


def test_first_updates_follow_the_chapter_example():
    # K = 10, residual samples 4, -2, 6, 3: the chapter's integer M0 and the
    # real running value with the same weights 1, 1/2, 1/4, 1/4
    word = np.zeros(len(stat.FIELDS), dtype=np.int64)
    real = 0.0
    integers, reals = [], []
    for count, sample in enumerate((4, -2, 6, 3)):
        shift = stat.forgetting_shift(count, 10)
        word = stat.fixed_update(word, np.array([sample, 0, 0]), shift)
        real += 2.0 ** -shift * (sample - real)
        integers.append(int(word[0]))
        reals.append(real)
    assert integers == [16384, 4096, 9216, 9984]
    assert reals == [4.0, 1.0, 2.25, 2.4375]


def test_forgetting_shift_is_bit_length_capped_at_k():
    assert [stat.forgetting_shift(n, 10) for n in (0, 1, 2, 3, 4, 5, 1000)] == [0, 1, 2, 2, 3, 3, 10]
    assert stat.forgetting_shift(1023, 4) == 4


def test_white_residual_solve_matches_the_chapter_example():
    mean = np.zeros(3)
    second = 25.0 * np.eye(3)
    entries, singular = stat.solve(mean, second, TARGET, 12)
    assert not singular and len(entries) == 1
    entry = entries[0]
    assert abs(entry["p1"]) < 1e-12 and abs(entry["p2"]) < 1e-12
    assert abs(16.0 * math.log(16.0 * entry["variance"]) - 95.87) < 0.01
    ideal = [stat.ideal_triplet(24 + d, TARGET)[0] for d in range(2)]
    # the chapter's integer result: ADD 96, M = 10 and S = 4
    assert stat.entry_matches((0, 0, 96, 0x4A, *ideal), entry) is None
    assert stat.entry_matches((0, 0, 99, 0x4A, *ideal), entry) is not None
    assert stat.entry_matches((0, 0, 96, 0x48, *ideal), entry) is not None
    assert stat.entry_matches((3, 0, 96, 0x4A, *ideal), entry) is not None


def test_solve_agrees_with_least_squares():
    rng = np.random.default_rng(5)
    white = rng.normal(0.0, 3.0, 20000)
    r = white.copy()
    r[1:] += 0.5 * white[:-1]
    r[2:] -= 0.2 * white[:-2]
    r += 1.5
    vectors = np.stack([r[2:], r[1:-1], r[:-2]], axis=1)
    entries, _ = stat.solve(vectors.mean(axis=0), vectors.T @ vectors / len(vectors), TARGET, 5)
    design = np.column_stack([np.ones(len(vectors)), vectors[:, 1], vectors[:, 2]])
    coef, *_ = np.linalg.lstsq(design, vectors[:, 0], rcond=None)
    error = vectors[:, 0] - design @ coef
    entry = entries[0]
    assert abs(entry["p1"] - coef[1]) < 1e-9 and abs(entry["p2"] - coef[2]) < 1e-9
    assert abs(entry["variance"] - error.var()) < 1e-6
    s0, s1, s2 = stat.ideal_triplet(10, TARGET)
    assert abs(entry["tb"][0] - (s0 - coef[1] * s1 - coef[2] * s2 + coef[0])) < 1e-6


def test_singular_and_either_way_cases():
    equal = np.array([[4.0, 1.0, 1.0], [1.0, 9.0, 9.0], [1.0, 9.0, 9.0]])
    assert stat.solve(np.zeros(3), equal, TARGET, 0) == ([], True)
    flat = np.diag([4.0, 0.0, 9.0])
    assert stat.solve(np.zeros(3), flat, TARGET, 0)[1]
    rho = 0.98
    near = np.array([[4.0, 0.5, 0.5], [0.5, 1.0, rho], [0.5, rho, 1.0]])
    entries, singular = stat.solve(np.zeros(3), near, TARGET, 0)
    assert not singular and None in entries


def fields_of(mean, cov):
    """Pending fields in 1/256 of real means and covariances."""
    second = {key: cov[key] + mean[int(key[0])] * mean[int(key[1])] for key in cov}
    return [math.floor(value * 256) for value in list(mean) + [second[key] for key in
                                                               ("00", "01", "02", "11", "12", "22")]]


def predictable_context(rng):
    """Moments of a residual predicted from r_k-1 and r_k-2 with taps up to 2 in size.

    The spread of r_k-1 and r_k-2 stays at 0.5 or more. Below that, with means
    of 20, the rounding of M_i*M_j to 1/4096 alone moves a tap by 2/64."""
    while True:
        sigma1 = math.exp(rng.uniform(math.log(0.5), math.log(50)))
        sigma2 = max(0.5, sigma1 * math.exp(rng.uniform(-1.5, 1.5)))
        rho = rng.uniform(-0.97, 0.97)
        p1, p2 = rng.uniform(-2, 2, 2)
        c11, c22, c12 = sigma1 ** 2, sigma2 ** 2, rho * sigma1 * sigma2
        predicted = p1 * p1 * c11 + 2 * p1 * p2 * c12 + p2 * p2 * c22
        cov = {"00": predicted + math.exp(rng.uniform(math.log(0.1), math.log(50))),
               "01": p1 * c11 + p2 * c12, "02": p1 * c12 + p2 * c22,
               "11": c11, "12": c12, "22": c22}
        mean = [0.0] * 3 if rng.random() < 0.5 else list(rng.uniform(-20, 20, 3))
        fields = fields_of(mean, cov)
        if max(abs(value) for value in fields[3:]) < 16000 * 256:
            return fields


def test_integer_solve_follows_the_chapter_example():
    # white residuals of variance 25: ADD 96, M = 10 and S = 4, taps 0
    fields = fields_of([0.0] * 3, {"00": 25.0, "01": 0.0, "02": 0.0, "11": 25.0, "12": 0.0, "22": 25.0})
    done = stat.integer_solve(fields, TARGET, 12)
    ideal = [stat.ideal_triplet(24 + d, TARGET)[0] for d in range(2)]
    assert done["singular"] is None and done["values"] == (0, 0, 96, 0x4A, *ideal)


def test_integer_solve_matches_the_unit_model_and_the_float_solve():
    """The unit testbench's integer solve is a second implementation of the
    chapter, so the two must agree bit for bit. Where the float solve is clear
    of every border, the integer taps must be within 1 of 64p and a numerator
    that needs an exponent above 0 must still give the float taps."""
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "stat"))
    import stat_model

    rng = np.random.default_rng(12)
    widened = 0
    for _ in range(10000):
        fields = predictable_context(rng)
        context = int(rng.integers(0, 16))
        target = tuple(int(value) for value in rng.integers(-40, 41, 3))
        done = stat.integer_solve(fields, target, context)
        other = stat_model.int_solve(fields, target, context)
        assert done["singular"] == (other["why"] if other["singular"] else None), fields
        if done["singular"]:
            continue
        assert list(done["values"]) == list(other["values"]), fields
        mean, second = stat.fixed_to_real([value << 4 for value in fields[:3]]
                                          + [value << 2 for value in fields[3:]])
        entries, singular = stat.solve(mean, second, target, context)
        if singular or None in entries:
            continue
        taps = [64.0 * entries[0]["p1"], 64.0 * entries[0]["p2"]]
        assert all(abs(got - want) <= 1.0 for got, want in zip(done["values"][:2], taps)), fields
        widened += max(done["shifts"]) > 0
    assert widened >= 10


def test_numerator_that_fits_no_exponent_is_singular_without_a_border():
    # r_k-1 and r_k-2 correlated at 0.99, and r_k far too large a projection
    # on both for the variance of r_k, which no covariance matrix allows
    fields = fields_of([0.0] * 3, {"00": 1.0, "01": 20.0, "02": -20.0, "11": 100.0, "12": 99.0,
                                   "22": 100.0})
    assert stat.integer_solve(fields, TARGET, 3)["singular"] == "numerator"
    mean, second = stat.fixed_to_real([value << 4 for value in fields[:3]]
                                      + [value << 2 for value in fields[3:]])
    assert stat.solve(mean, second, TARGET, 3) == ([], True)


def test_turns_give_every_track_one_job_per_round():
    starts = sorted((offset, slot) for slot in range(4) for offset in stat.job_offsets(slot))
    assert [slot for _, slot in starts] == [1, 2, 3, 0]
    assert stat.ROUND == 112
    gaps = [b[0] - a[0] for a, b in zip(starts, starts[1:])] + [starts[0][0] + 112 - starts[-1][0]]
    assert sorted(gaps) == [25, 29, 29, 29]
    # every start lies in the track's own slot, on a frame counter of zero
    for offset, slot in starts:
        assert (offset + 3) % 4 == slot and ((offset + 3) // 4) % 7 == 0


def test_add_euclid_follows_the_weight():
    # weight 1/4 stands for a variance of 64, and 16 ln 1024 = 110.9
    assert stat.add_euclid(8, 5) == 111
    assert stat.add_euclid(15, 0) == 45
    assert stat.add_euclid(0, 5) == 0
    assert stat.add_euclid(1, 15) == 255
    for mantissa in range(8, 16):
        for shift in range(0, 8):
            exact = 16.0 * np.log(16.0 * 16.0 * 2.0 ** shift / mantissa)
            assert abs(stat.add_euclid(mantissa, shift) - exact) <= 1.0
    entry = stat.euclid_entry(0x582, TARGET, 5)
    assert entry["add"] == 111 and entry["weight"] == 0x58


def words_of(bits, y, start=100, step=4, train=0, hold=0):
    """Engine words of slot 0, one every step cycles. train and hold are one
    flag for every word or one per word, and a training word's known bit is
    its detected bit."""
    train = np.broadcast_to(train, len(bits))
    hold = np.broadcast_to(hold, len(bits))
    return [(start + step * i, 0, int(b), int(v), 0, int(t), int(b), int(h))
            for i, (b, v, t, h) in enumerate(zip(bits, y, train, hold))]


def first_words(count, total):
    """Flags that are high on the first count words of total."""
    return np.arange(total) < count


def drifted_target_run(mu):
    """600 words of a channel with T1 = 44 against the target's 12, at K 6."""
    rng = np.random.default_rng(2)
    bits = rng.integers(0, 2, 600)
    a = 2 * bits - 1
    y = np.clip(40 * a + 44 * np.roll(a, 1) - 8 * np.roll(a, 2), -128, 127)
    model, _ = stat.run_track(registers(cfg(ctx_en=0, tgt_en=1, k=6, mu=mu)), 0,
                              words_of(bits, y, train=first_words(32, 600)), [], 100 + 4 * 600)
    return model


def test_target_commits_once_per_256_words():
    model = drifted_target_run(12)
    commit_words = [(cycle - stat.COMMIT_DELAY - 100) // 4 for cycle, _ in model.commits]
    assert commit_words == [255, 511]
    # Words 4 to 255 adapt with a residual of exactly 32 on a_k-1, so the
    # first interval moves A1 by 252 * 32 * 2^-12 = 1.97 and commits T1 = 14.
    assert model.commits[0][1][1] == 14
    assert model.commits[1][1][1] > 14


def test_small_steps_are_taken_as_the_larger_of_12_and_k_plus_4():
    for k in range(16):
        for mu in range(16):
            taken_k = min(10, max(4, k))
            assert stat.stat_config(cfg(tgt_en=1, k=k, mu=mu))["mu"] == max(12, taken_k + 4, mu)


def test_tgt_mu_10_and_11_adapt_as_12_at_k_6():
    # 2^-10 would commit T1 = 12 + 7.9 = 20 first, and 2^-13 commits 13
    reference = drifted_target_run(12).commits
    for mu in (0, 10, 11):
        assert drifted_target_run(mu).commits == reference
    assert drifted_target_run(13).commits[0][1][1] == 13


def test_held_words_teach_nothing_and_training_uses_the_known_bits():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 400)
    y = rng.integers(-60, 60, 400)
    held, _ = stat.run_track(registers(cfg()), 0, words_of(bits, y, hold=1), [], 2000)
    assert held.updates == 0 and not held.writes
    trained, _ = stat.run_track(registers(cfg()), 0, words_of(bits, y, train=1), [], 2000)
    # one training word arms the track, and the detected bits follow it
    plain, _ = stat.run_track(registers(cfg()), 0, words_of(bits, y, train=first_words(1, 400)),
                              [], 2000)
    assert trained.updates == plain.updates == 400 - stat.FILL_FULL
    assert np.allclose(trained.mean, plain.mean)


def test_words_before_the_first_training_word_teach_nothing():
    # 600 words of lead-in at MIN_COUNT 2, which would solve every context
    # if they counted, then 64 training words and data
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, 1000)
    y = rng.integers(-60, 60, 1000)
    settings = cfg(ctx_en=1, tgt_en=1, k=6, mu=10, min_count=2)
    index = np.arange(1000)
    train = (index >= 600) & (index < 664)
    lead_in, _ = stat.run_track(registers(settings), 0, words_of(bits, y), [], 5000)
    assert lead_in.adapting == lead_in.updates == 0
    assert not lead_in.arms and not lead_in.writes and not lead_in.commits
    model, _ = stat.run_track(registers(settings), 0, words_of(bits, y, train=train), [], 5000)
    assert model.arms == [100 + 4 * 600]
    # the fifth training word is the first that adapts
    assert model.adapting == model.updates == 1000 - 600 - stat.FILL_FULL
    assert model.writes

    # held training words never arm the track
    held, _ = stat.run_track(registers(settings), 0, words_of(bits, y, train=train, hold=train),
                             [], 5000)
    assert held.adapting == 0 and not held.arms and not held.writes and not held.commits
    # with the first two held, the count starts at the third
    late, _ = stat.run_track(registers(settings), 0,
                             words_of(bits, y, train=train, hold=train & (index < 602)), [], 5000)
    assert late.arms == [100 + 4 * 602] and late.adapting == 1000 - 602 - stat.FILL_FULL


def test_context_reset_and_enable_low_disarm_until_the_next_training_word():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 2, 1000)
    y = rng.integers(-60, 60, 1000)
    settings = cfg(ctx_en=1, tgt_en=1, k=6, mu=10, min_count=2)
    index = np.arange(1000)
    words = words_of(bits, y, train=(index < 64) | ((index >= 600) & (index < 632)))

    def run(writes):
        track = registers(settings)
        for cycle, value in writes:
            track.write(cycle, regmap.TRK_CTRL, value)
        return stat.run_track(track, 0, words, [], 5000)[0]

    reset = 1 | 1 << regmap.CTRL_CTX_RESET
    # a context reset between words 300 and 301: words 4 to 300 adapt, then
    # none until the second burst, whose fifth word (604) adapts again
    between = run([(100 + 4 * 300 + 2, reset)])
    assert between.arms == [100, 100 + 4 * 600]
    assert between.adapting == (301 - 4) + (1000 - 604)
    # ENABLE low between the same words does the same
    enable = run([(100 + 4 * 300 + 1, 0), (100 + 4 * 300 + 2, 1)])
    assert enable.arms == between.arms and enable.adapting == between.adapting
    # A reset in the cycle of word 600 lets that word adapt with the count it
    # finds, and its clear wins over the word's own advance, so word 601 arms.
    same = run([(100 + 4 * 600, reset)])
    assert same.arms == [100, 100 + 4 * 601]
    assert same.adapting == (601 - 4) + (1000 - 605)


def test_unit_model_arms_and_adapts_on_the_same_words():
    """The unit testbench's model is a second implementation of the rule, so
    on the same words and context resets both must arm at the same words and
    adapt the same number of them."""
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "stat"))
    import stat_model

    rng = np.random.default_rng(8)
    total = 1500
    bits = rng.integers(0, 2, total)
    y = rng.integers(-60, 60, total)
    index = np.arange(total)
    train = ((index >= 200) & (index < 260)) | ((index >= 900) & (index < 910))
    hold = (index >= 200) & (index < 203) | (rng.random(total) < 0.02)
    words = words_of(bits, y, train=train, hold=hold)
    # a reset between words, and one in the cycle of training word 903
    resets = [100 + 4 * 500 + 1, 100 + 4 * 903]
    settings = cfg(ctx_en=1, tgt_en=1, k=6, mu=10, min_count=2)
    track = registers(settings)
    for cycle in resets:
        track.write(cycle, regmap.TRK_CTRL, 1 | 1 << regmap.CTRL_CTX_RESET)
    reference, _ = stat.run_track(track, 0, words, [], 100 + 4 * total + 200)

    end = 100 + 4 * total
    stim, pulses = [0] * end, [0] * end
    for cycle, _, bit, value, _, known, _, held in words:
        stim[cycle] = (1 | bit << stat_model.W_BIT | known << stat_model.W_TRAIN
                       | bit << stat_model.W_TRAIN_BIT | held << stat_model.W_HOLD | (value & 0xFF) << 8)
    for cycle in resets:
        pulses[cycle] = 1
    target = sum((value & 0xFF) << (8 * i) for i, value in enumerate(TARGET))
    unit = stat_model.Engine([stat_model.Config(1, target, settings, 0x582)], stim, pulses, 1).run(end)
    assert [cycle for cycle, _ in unit.arms] == reference.arms == [100 + 4 * word for word in (203, 900, 904)]
    assert len(unit.adapting) == reference.adapting > 0
    # The reference model lets a context reset's clear of the counts undo
    # the updates in flight, where the unit model drops them, so the
    # contexts' counts are compared.
    assert unit.state[0].counts == [int(count) for count in reference.count]
    assert sum(unit.state[0].counts) > 0


def test_euclidean_store_gives_the_euclidean_decisions():
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, 3000)
    y = floatdet.ideal_sequence(bits, TARGET) + rng.normal(0.0, 12.0, len(bits))
    y = np.clip(np.round(y), -128, 127)
    initial = [stat.euclid_entry(0x582, TARGET, c) for c in range(16)]
    cycles = np.arange(len(y)) * 4
    metrics = stat.timed_metrics(y, cycles, stat.run_starts(cycles), [], initial)
    assert np.array_equal(floatdet.viterbi(metrics), floatdet.detect(y, TARGET, euclid=True))


def test_pending_register_floors_the_fields_to_1_256():
    # K = 10 after one update of 3 and one of -2: M0 = 0.5 exactly, and an
    # update of 1 then gives 0.5 + (1 - 0.5)/4 = 0.625 in 12 bits
    word = np.zeros(len(stat.FIELDS), dtype=np.int64)
    for count, sample in enumerate((3, -2, 1)):
        word = stat.fixed_update(word, np.array([sample, sample, 0]),
                                 stat.forgetting_shift(count, 10))
    assert int(word[0]) == 2560
    mean, second = stat.fixed_to_real(word)
    assert mean[0] == 0.625 and second[0, 1] == second[1, 0]
    # a field below 1/256 reads as zero, and a negative one floors down
    word = np.zeros(len(stat.FIELDS), dtype=np.int64)
    word[0] = 15
    word[1] = -1
    word[3] = 3
    mean, second = stat.fixed_to_real(word)
    assert mean[0] == 0.0 and mean[1] == -1.0 / 256.0 and second[0, 0] == 0.0


def test_negative_covariance_of_floored_moments_keeps_the_weight_check():
    # floored moments can give C00 below zero; the chapter clips it to zero,
    # so the gain is zero and an exact weight of 15 for a variance near zero
    # passes while a weight of 8 does not
    mean = np.array([2.0, 0.0, 0.0])
    second = np.diag([4.0 - 1.0 / 256.0, 9.0, 4.0])
    entries, singular = stat.solve(mean, second, TARGET, 3)
    assert not singular and entries[0]["gain"] == 0.0
    ideal = [round(v) for v in entries[0]["tb"]]
    assert stat.entry_matches((0, 0, 0, 0x0F, *ideal), entries[0]) is None
    assert stat.entry_matches((0, 0, 0, 0x08, *ideal), entries[0]) is not None


def refresh_run(commit_between):
    """A track whose store holds a solved entry in context 0 when a refresh
    turn starts at cycle 1000, optionally with a commit that changes its taps
    between the refresh's two reads."""
    track = stat.StatTrack(registers(cfg()), 0)
    solved = {"kind": "exact", "p1": 10, "p2": -5, "add": 90, "weight": 0x4C, "tb": [30, 40]}
    track.store[0] = [solved]
    track.refresh_left, track.refresh_next, track.refresh_delta = 16, 0, (1, 0)
    events = []
    track.job(1000, lambda cycle, priority, kind, data: events.append((cycle, kind, data)))
    # two contexts per turn, read in phases 4 and 16, written in 12 and 24
    assert [(cycle, kind) for cycle, kind, _ in events] == [
        (1004, "refresh_taps"), (1012, "refresh"), (1016, "refresh_taps"), (1024, "refresh")]
    track.refresh_read_taps(events[0][2])
    if commit_between:
        track.store[0] = [dict(solved, p1=20, tb=[25, 35])]
    track.refresh_read(1012, events[1][2])
    return track


def test_refresh_moves_the_entry_or_writes_back_a_commit_that_changed_the_taps():
    moved = refresh_run(False)
    # a change of one in T1 moves TB0 of context 0 (bits all -1) by
    # a_k-1*dT1 - p1*(a_k-2*dT1) = -1 + 10/64, which rounds to -1
    assert moved.store[0][0]["tb"] == [29, 39] and moved.store[0][0]["p1"] == 10
    assert moved.writes and moved.writes[-1][0] == 1012
    kept = refresh_run(True)
    assert kept.store[0][0]["tb"] == [25, 35] and kept.store[0][0]["p1"] == 20
    assert kept.writes[-1][0] == 1012 and kept.writes[-1][2][0]["tb"] == [25, 35]
    assert moved.refresh_left == kept.refresh_left == 14


def test_chapter_refresh_example_moves_tb0_by_three():
    # context 12, dT1 = 2, P1 = 26, P2 = -8: TB0 = 40 committed ends as 43
    entry = {"kind": "exact", "p1": 26, "p2": -8, "add": 90, "weight": 0x4C, "tb": [40, 40]}
    assert stat.refresh_entry(entry, 12, (2, 0))["tb"][0] == 43


def test_solve_locks_the_pending_register_in_phases_0_to_7():
    track = stat.StatTrack(registers(cfg()), 0)
    moments = (np.zeros(3), np.eye(3) * 25.0)
    track.set_pending(990, (track.epoch, 3, *moments))
    events = []
    track.job(1000, lambda cycle, priority, kind, data: events.append((cycle, kind, data)))
    assert [(cycle, kind) for cycle, kind, _ in events] == [(1024, "write")]
    for cycle in (1000, 1007):
        track.set_pending(cycle, (track.epoch, 5, *moments))
        assert track.pending is None
    track.set_pending(1008, (track.epoch, 5, *moments))
    assert track.pending is not None and track.pending[0] == 5
    assert track.lost_pending == 2


def test_read_back_judges_each_field_at_its_own_read():
    def exact(tb):
        return [{"kind": "exact", "p1": 1, "p2": 0, "add": 111, "weight": 88, "tb": [tb, tb]}]

    before, after = exact(53), exact(54)
    # a refresh writes T_b between the reads of P1 and of TB0
    assert stat.read_back_problem((1, 0, 111, 88, 53, 53), [before] * 6) is None
    assert stat.read_back_problem((1, 0, 111, 88, 54, 54), [before] * 4 + [after] * 2) is None
    assert stat.read_back_problem((1, 0, 111, 88, 53, 53), [before] * 4 + [after] * 2)
    assert stat.read_back_problem((1, 0, 111, 88, 54, 54), [before] * 6)


def test_block_reset_puts_the_registers_back_and_restarts_the_slot_phase():
    # DET_TARGET written before a block reset and not after it: the solve and
    # the residuals after the reset use its reset value
    target = sum((value & 0xFF) << (8 * i) for i, value in enumerate((40, -12, -25)))
    writes = [(10, regmap.DET_TARGET, target), (10, regmap.STAT_CFG, cfg()),
              (10, regmap.TRK_CTRL, 1), (1020, regmap.STAT_CFG, cfg(k=6)),
              (1025, regmap.TRK_CTRL, 1), (1028, regmap.DET_STAGE_P1, 5),
              (1030, regmap.DET_COMMIT, 3)]
    track = stat.reset_registers((1, 4, 10), writes, [(1000, 1010)], 0, 0)
    reset = regmap.track_reset_values(10)
    assert stat.target_of(track.value(regmap.DET_TARGET, 999)) == (40, -12, -25)
    for cycle in (1000, 1015, 5000):
        assert track.value(regmap.DET_TARGET, cycle) == reset[regmap.DET_TARGET]
    assert track.value(regmap.STAT_CFG, 1005) == reset[regmap.STAT_CFG]
    assert track.value(regmap.STAT_CFG, 1020) == cfg(k=6)
    assert (1000, reset[regmap.TRK_CTRL]) in track.changes(regmap.TRK_CTRL)
    # slot 0 is at the detector input in cycles 1 + 4i after a release
    commits = stat.register_commits(track, 0, [0, 1010])
    assert [(landing, data[:2]) for landing, data in commits] == [(1031, (3, 5))]
