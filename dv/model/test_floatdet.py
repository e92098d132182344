"""Float detector against brute force and known noise statistics."""

import itertools

import numpy as np

from rftmodel import floatdet, plant


def brute_force(metrics):
    """Minimum-metric bit sequence by enumerating every start state and path."""
    steps = len(metrics)
    best = None
    for bits in itertools.product((0, 1), repeat=steps + 4):
        total = 0.0
        for step in range(steps):
            window = bits[step:step + 5]
            context = (window[4] << 3) | (window[3] << 2) | (window[2] << 1) | window[1]
            total += metrics[step, (context << 1) | window[0]]
        if best is None or total < best[0]:
            best = (total, bits[4:])
    return np.array(best[1])


def test_viterbi_matches_brute_force():
    rng = np.random.default_rng(11)
    for _ in range(20):
        metrics = rng.uniform(0.0, 4.0, size=(9, 32))
        assert np.array_equal(floatdet.viterbi(metrics), brute_force(metrics))


def test_chunked_viterbi_matches_single_chunk():
    rng = np.random.default_rng(12)
    bits = rng.integers(0, 2, 3 * floatdet.CHUNK + 500)
    target = (1.0, 0.0, -1.0)
    y = floatdet.ideal_sequence(bits, target) + 0.45 * rng.standard_normal(len(bits))
    metrics = floatdet.branch_metric_table(y, target, None, euclid=True)
    chunked = floatdet.viterbi(metrics)
    saved = floatdet.CHUNK
    try:
        floatdet.CHUNK = len(bits)
        whole = floatdet.viterbi(metrics)
    finally:
        floatdet.CHUNK = saved
    assert np.count_nonzero(chunked != whole) <= 2


def test_noise_free_decisions_are_exact():
    rng = np.random.default_rng(13)
    bits = rng.integers(0, 2, 5000)
    target = (1.0, 0.6, -0.4)
    y = floatdet.ideal_sequence(bits, target)
    decided = floatdet.detect(y, target, euclid=True)
    assert np.array_equal(decided[2:], bits[2:])


def test_training_recovers_ar_noise():
    rng = np.random.default_rng(14)
    bits = rng.integers(0, 2, 200000)
    target = (1.0, 0.5, -0.3)
    p1_true, p2_true, sigma = 0.6, -0.2, 0.1
    noise = np.zeros(len(bits))
    white = sigma * rng.standard_normal(len(bits))
    for index in range(2, len(bits)):
        noise[index] = p1_true * noise[index - 1] + p2_true * noise[index - 2] + white[index]
    y = floatdet.ideal_sequence(bits, target) + noise + 0.05
    stats = floatdet.train_statistics(y, bits, target)
    assert np.allclose(stats.p1, p1_true, atol=0.03)
    assert np.allclose(stats.p2, p2_true, atol=0.03)
    assert np.allclose(stats.variance, sigma ** 2, rtol=0.08)
    assert np.allclose(stats.bias, 0.05 * (1 - p1_true - p2_true), atol=0.01)


def test_forgetting_tracker_starts_without_bias():
    rng = np.random.default_rng(15)
    vectors = rng.standard_normal((3000, 3))
    for count in (1, 2):
        probe = floatdet.ForgettingTracker(k=10)
        for vector in vectors[:count]:
            probe.update(5, vector)
        assert np.allclose(probe.mean[5], vectors[:count].mean(axis=0))
    for count in (16, 64):
        errors = []
        for trial in range(200):
            probe = floatdet.ForgettingTracker(k=6)
            for vector in rng.standard_normal((count, 3)):
                probe.update(0, vector)
            errors.append(probe.second[0, 0, 0])
        assert abs(np.mean(errors) - 1.0) < 0.1


def test_noise_predictive_beats_euclidean():
    rng = np.random.default_rng(16)
    bits = rng.integers(0, 2, 60000)
    target = (1.0, 0.6, -0.4)
    samples = plant.read_back(bits, 2.0, 0.1, 0.06, rng)
    coefs, delay = plant.design_equalizer(samples[:5000], bits[:5000], target)
    y = plant.equalize(samples, coefs, delay)
    stats = floatdet.train_statistics(y[:20000], bits[:20000], target)
    euclid = np.count_nonzero(floatdet.detect(y[20000:], target, euclid=True) != bits[20000:])
    predictive = np.count_nonzero(floatdet.detect(y[20000:], target, stats) != bits[20000:])
    assert predictive * 3 < euclid
