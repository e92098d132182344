"""Bit-exact units against independent float computations and the
chapters' worked examples."""

import math
import os
import re

import numpy as np

from rftmodel import bmu, eq, fe, itr, regmap, sova
from rftmodel.fixed import sat

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def chapter_table():
    """The Farrow coefficients C[k][p] as the timing recovery chapter lists them."""
    with open(os.path.join(REPO, "doc", "units", "itr.rst"), encoding="utf-8") as handle:
        text = handle.read().replace("\u2212", "-")
    rows = dict(re.findall(r"^C(\d)_p\s+(-?\d+\s+-?\d+\s+-?\d+)\s*$", text, re.MULTILINE))
    assert sorted(rows) == ["0", "1", "2", "3"]
    return [[int(value) for value in rows[str(order)].split()] for order in range(4)]


def farrow_float(taps, mu, table=None):
    """The Farrow cubic in d = mu - 1/2 in real arithmetic, from the chapter's table."""
    table = table or chapter_table()
    x = {index - 2: value for index, value in enumerate(taps)}
    d = mu - 0.5
    total = 0.0
    for order in range(4):
        sign = 1 if order % 2 == 0 else -1
        sub = sum(table[order][p] * (x[1 + p] + sign * x[-p]) for p in range(3)) / 4096
        total += sub * d ** order
    return total


# register map

def test_register_offsets_match_header():
    header = os.path.join(REPO, "rtl", "include", "rft_regmap.vh")
    with open(header, encoding="ascii") as handle:
        text = handle.read()
    found = dict(re.findall(r"localparam \[11:0\] R_(\w+) = 12'h([0-9A-Fa-f]+);", text))
    assert len(found) > 30
    for name, value in found.items():
        if name == "WR_PRECOMP_BASE":
            continue
        assert getattr(regmap, name) == int(value, 16), name


def test_status_fields_and_search_window_match_header():
    header = os.path.join(REPO, "rtl", "include", "rft_regmap.vh")
    with open(header, encoding="ascii") as handle:
        text = handle.read()
    fields = dict(re.findall(r"localparam integer F_STATUS_(\w+) = (\d+);", text))
    assert {"ACQUIRING", "LOCKED", "TONE_MISS"} <= set(fields)
    for name, value in fields.items():
        assert getattr(regmap, "STATUS_" + name) == int(value), name
    mask = int(re.search(r"MASK_PRE_SEARCH = 32'h([0-9A-Fa-f_]+);", text).group(1).replace("_", ""), 16)
    assert mask == (1 << regmap.PRE_SEARCH_WINDOW_W) - 1 << regmap.PRE_SEARCH_WINDOW_LSB
    assert regmap.track_reset_values(10)[regmap.PRE_SEARCH] == 0
    replay = regmap.RegisterReplay(1, 4, 10)
    assert replay.write(7, (2 << 12) | regmap.PRE_SEARCH, 40)
    assert replay.track(0, 2).value(regmap.PRE_SEARCH, 7) == 40


def test_refused_writes_change_nothing():
    replay = regmap.RegisterReplay(2, 3, 10)
    assert not replay.write(5, (0 << 14) | regmap.TRK_BIT_PERIOD, 0x100000)
    assert not replay.write(5, (0 << 14) | (3 << 12) | regmap.TRK_CTRL, 1)
    assert not replay.write(5, (2 << 14) | regmap.TRK_CTRL, 1)
    assert not replay.write(5, (0 << 14) | regmap.FIR_COEF_BASE + 40, 1)
    assert not replay.write(5, regmap.TRK_CTRL | 2, 1)
    assert replay.write(6, (1 << 14) | (2 << 12) | regmap.TRK_BIT_PERIOD, 0x300000)
    registers = replay.track(1, 2)
    assert registers.value(regmap.TRK_BIT_PERIOD, 5) == 0x400000
    assert registers.value(regmap.TRK_BIT_PERIOD, 6) == 0x300000
    assert replay.track(0, 0).value(regmap.TRK_BIT_PERIOD, 9) == 0x400000


def test_clear_within_the_low_phase_does_not_extend_it():
    registers = regmap.RegisterReplay(1, 4, 10).track(0, 1)
    enable = 1 << regmap.CTRL_ENABLE
    registers.write(100, regmap.TRK_CTRL, enable)
    registers.write(200, regmap.TRK_CTRL, 0)
    registers.write(204, regmap.TRK_CTRL, enable)
    registers.write(210, regmap.TRK_CTRL, 0)
    registers.write(220, regmap.TRK_CTRL, enable)
    assert registers.value(regmap.TRK_CTRL, 231) == 0
    assert registers.value(regmap.TRK_CTRL, 232) == enable


def test_cleared_enable_is_applied_for_32_cycles():
    # writes logged in the cycle S + 2 of their setup phase
    registers = regmap.RegisterReplay(1, 4, 10).track(0, 1)
    enable = 1 << regmap.CTRL_ENABLE
    hold = 1 << regmap.CTRL_ADAPT_HOLD
    registers.write(100, regmap.TRK_CTRL, enable)
    registers.write(200, regmap.TRK_CTRL, 0)
    registers.write(204, regmap.TRK_CTRL, enable | hold)
    assert registers.value(regmap.TRK_CTRL, 203) == 0
    assert registers.value(regmap.TRK_CTRL, 231) == hold
    assert registers.value(regmap.TRK_CTRL, 232) == enable | hold
    # a later clear, and a write inside its low phase that is overtaken
    registers.write(300, regmap.TRK_CTRL, 0)
    registers.write(310, regmap.TRK_CTRL, enable)
    registers.write(320, regmap.TRK_CTRL, enable | hold)
    assert registers.value(regmap.TRK_CTRL, 319) == 0
    assert registers.value(regmap.TRK_CTRL, 331) == hold
    assert registers.value(regmap.TRK_CTRL, 332) == enable | hold
    # a set after the low phase takes effect at once
    registers.write(400, regmap.TRK_CTRL, 0)
    registers.write(440, regmap.TRK_CTRL, enable)
    assert registers.value(regmap.TRK_CTRL, 439) == 0
    assert registers.value(regmap.TRK_CTRL, 440) == enable


# front end

def _views(values):
    def lookup(offset):
        return values.get(offset, regmap.TRACK_RESET.get(offset, 0))
    return {stage: lookup for stage in range(1, 5)}


def test_front_end_passes_samples_and_flags_saturation():
    views = _views({regmap.TRK_CTRL: 1, regmap.FE_DC: 0x6A00})
    state = fe.TrackState()
    for x in (-128, -5, 0, 7, 127):
        xq, flags, events, state = fe.condition(state, x, views, False)
        assert xq == 2 * x
        clipped = x in (-128, 127)
        assert bool(flags & fe.FLAG_ERASE) == clipped
        assert (fe.EVT_SAT in events) == clipped


def test_front_end_asymmetry_matches_float():
    views = _views({regmap.TRK_CTRL: 1, regmap.FE_ASYM: 100})
    for x in range(-120, 121, 7):
        xq, _, _, _ = fe.condition(fe.TrackState(), x, views, False)
        assert abs(xq - (2 * x - 100 * (2 * x) ** 2 / 2 ** 16)) <= 0.5 + 1e-9


def test_dc_loop_converges_to_offset():
    views = _views({regmap.TRK_CTRL: (1 << regmap.CTRL_ENABLE) | (1 << regmap.CTRL_DC_LOOP_EN),
                    regmap.FE_DC: 0x6600})
    rng = np.random.default_rng(3)
    state = fe.TrackState()
    offset = 9.3
    codes = []
    for k in range(20000):
        code = fe.offset_code(state.estimate)
        analog = offset - code + 20 * math.sin(0.9 * k) + rng.normal(0, 1)
        x = int(max(-128, min(127, round(analog))))
        _, _, _, state = fe.condition(state, x, views, False)
        codes.append(state.estimate / 2 ** 16)
    assert abs(np.mean(codes[-2000:]) - offset) < 0.5


def test_dropout_starts_after_count():
    views = _views({regmap.TRK_CTRL: 1, regmap.FE_DROPOUT: (4 << 16) | (10 << 8) | 8})
    state = fe.TrackState()
    for k in range(300):
        _, _, _, state = fe.condition(state, 60 if k % 2 else -60, views, False)
    flagged = []
    for k in range(200):
        _, flags, _, state = fe.condition(state, 0, views, False)
        flagged.append(bool(flags & fe.FLAG_ERASE))
    first = flagged.index(True)
    assert all(flagged[first:])
    envelope = 120 * 256.0
    weak = None
    for k in range(200):
        envelope -= envelope / 16
        if envelope < 8 * 512 and weak is None:
            weak = k
    assert abs(first - (weak + 9)) <= 2


def test_frame_marker_realignment_flags_one_window():
    writes = [(0, (slot << 12) | regmap.TRK_CTRL, 1) for slot in range(4)]
    replay = regmap.RegisterReplay(1, 4, 10, writes)
    adc = []
    for cycle in range(200):
        frame = 1 if (cycle < 100 and cycle % 4 == 2) or (cycle >= 100 and cycle % 4 == 3) else 0
        adc.append((cycle, (cycle % 50) - 25, frame))
    words = fe.FrontEnd(4, lambda slot: replay.track(0, slot)).run(adc)
    valid = [word for word in words if word.valid]
    flagged = [word for word in valid if word.flags]
    assert len(flagged) == 4
    assert all(fe.EVT_FRAME_ERR in word.events for word in flagged)
    assert [word.slot for word in flagged] == [(flagged[0].slot + k) % 4 for k in range(4)]
    for word in valid:
        assert word.slot == word.cycle % 4
    before = [word for word in valid if word.cycle < flagged[0].cycle]
    after = [word for word in valid if word.cycle > flagged[-1].cycle]
    for word in before:
        assert word.value == 2 * (((word.cycle - 6) % 50) - 25)
    for word in after:
        assert word.value == 2 * (((word.cycle - 5) % 50) - 25)


# timing recovery

def test_farrow_table_is_the_chapters():
    assert itr.COEF == chapter_table()


def test_farrow_matches_the_float_cubic():
    # the roundings of v, t2, t1 and y add up to at most 0.67 LSB
    table = chapter_table()
    rng = np.random.default_rng(5)
    worst = 0.0
    for _ in range(3000):
        taps = [int(value) for value in rng.integers(-512, 512, 6)]
        mu = int(rng.integers(0, 4096))
        exact = farrow_float(taps, mu / 4096, table)
        if abs(exact) > 511:
            assert itr.farrow(taps, mu) == (511 if exact > 0 else -512)
            continue
        worst = max(worst, abs(itr.farrow(taps, mu) - exact))
    assert 0.3 < worst <= 0.67


def test_farrow_chapter_example_and_design_script():
    import design_farrow
    assert itr.farrow([0, 0, 100, 100, 0, 0], 0) == 99
    table = design_farrow.include_table()
    rng = np.random.default_rng(8)
    cases = [[511, -512] * 3, [-512, 511] * 3, [511] * 6, [-512] * 6]
    cases += [[int(value) for value in rng.integers(-512, 512, 6)] for _ in range(60)]
    for taps in cases:
        for mu in range(0, 4096, 7):
            assert itr.farrow(taps, mu) == design_farrow.farrow(taps, mu, table)[0], (taps, mu)


def strobe_times(start, period, count):
    return [1 + start / 2 ** 16 + k * period / 2 ** 21 for k in range(count)]


def window(x, cell):
    """Taps x_-2 .. x_3 of a strobe in cell, zeros before the run."""
    return [x[index] if index >= 0 else 0 for index in range(cell - 2, cell + 4)]


def test_strobes_follow_period_and_start():
    rng = np.random.default_rng(6)
    frames = 3000
    x = [int(v) for v in np.round(300 * np.sin(0.31 * np.arange(frames) + 0.2))]
    table = chapter_table()
    for period, start in ((0x300000, 0x8000), (0x2028F6, 0x1234), (0xA00000, 0xFFFF),
                          (int(rng.integers(0x2028F6, 0xA00000)), int(rng.integers(0, 1 << 16)))):
        out = itr.itr_track(x, [0] * frames, period, start)
        times = [t for t in strobe_times(start, period, frames) if math.floor(t) + 3 < frames]
        assert len(out) == len(times)
        for (frame, value, flags), t in zip(out, times):
            base = math.floor(t)
            mu = math.floor((t - base) * 4096) / 4096
            assert frame == base + 5
            assert abs(value - farrow_float(window(x, base), mu, table)) <= 0.67
            assert flags == 0


def test_chapter_example_pattern():
    x = [10 * k for k in range(30)]
    out = itr.itr_track(x, [0] * 30, 0x300000, 0x8000)
    frames = [frame for frame, _, _ in out]
    # strobes at 1.5, 3.0, 4.5 and 6.0, the first one in frame 4, whose
    # oldest tap is the zero before the run
    assert frames[:6] == [6, 8, 9, 11, 12, 14]
    table = chapter_table()
    for (_, value, _), t in zip(out[:4], (1.5, 3.0, 4.5, 6.0)):
        cell = math.floor(t)
        assert abs(value - farrow_float(window(x, cell), t - cell, table)) <= 0.67


def test_negative_step_stuffs_and_drops():
    frames = 400
    x = [int(v) for v in np.round(200 * np.sin(0.05 * np.arange(frames)))]
    period = 0x2028F6
    base = itr.itr_track(x, [0] * frames, period, 0)
    stepped = itr.itr_track(x, [0] * frames, period, 0, {100: -(1 << 13)})
    times = strobe_times(0, period, frames)
    shifted = [t if math.floor(t) + 3 < 100 else t - 0.5 for t in times]
    expected = []
    for t in shifted:
        cell = math.floor(t)
        if cell + 3 >= frames:
            break
        mu = math.floor((t - cell) * 4096) / 4096
        expected.append(farrow_float(window(x, cell), mu))
    values = [value for _, value, _ in stepped]
    assert len(values) >= len(base)
    assert len(expected) - 1 <= len(values) <= len(expected)
    assert max(abs(values[i] - expected[i]) for i in range(len(values))) <= 0.67
    assert not any(flags & fe.FLAG_SLIP for _, _, flags in stepped)

    # a second, larger step while the stuff waits drops one strobe
    dropped = itr.itr_track(x, [0] * frames, period, 0, {100: -(1 << 13), 101: -(1 << 14)})
    slipped = [index for index, (_, _, flags) in enumerate(dropped) if flags & fe.FLAG_SLIP]
    assert len(slipped) == 1
    again = [t if math.floor(t) + 3 < 101 else t - 1.0 for t in shifted]
    sent = sum(1 for t in again if math.floor(t) + 3 < frames)
    assert sent - 2 <= len(dropped) <= sent - 1


def test_skipped_flags_carry_to_next_interpolant():
    frames = 200
    x = [0] * frames
    flags = [0] * frames
    flags[50] = fe.FLAG_ERASE | fe.FLAG_FREEZE
    out = itr.itr_track(x, flags, 0x800000, 0)
    flagged = [frame for frame, _, word_flags in out if word_flags]
    assert flagged
    assert min(flagged) >= 52
    assert sum(1 for _, _, word_flags in out if word_flags) <= 2


# equalizer

def test_fir_matches_convolution():
    rng = np.random.default_rng(7)
    for taps in (8, 10, 14):
        coefs = [int(v) for v in rng.integers(-512, 512, taps)]
        z = [int(v) for v in rng.integers(-512, 512, 500)]
        out = eq.fir_track(z, [0] * len(z), coefs)
        full = np.convolve(np.array(z, float), np.array(coefs, float))[:len(z)] / 512
        expected = np.clip(np.floor(full + 0.5), -128, 127)
        assert [y for y, _ in out] == [int(v) for v in expected]


def test_fir_flags_and_invalid_words():
    coefs = [0] * 10
    coefs[5] = 256
    z = [None if k % 3 == 0 else k for k in range(60)]
    flags = [0] * 60
    flags[10] = fe.FLAG_ERASE | fe.FLAG_FREEZE
    out = eq.fir_track(z, flags, coefs)
    valid = [k for k in range(60) if z[k] is not None]
    assert len(out) == len(valid)
    position = valid.index(10)
    for index, (y, word_flags) in enumerate(out):
        if index >= 5:
            assert y == (valid[index - 5] + 1) // 2
        assert bool(word_flags & fe.FLAG_ERASE) == (index == position + 5)
        assert bool(word_flags & fe.FLAG_FREEZE) == (position <= index < position + 10)
    assert eq.fir_track([3, -3] + [0] * 5, [0] * 7, [256] + [0] * 7)[:2] == [(2, 0), (-1, 0)]


# branch metrics and ACS

def chapter_store():
    store = bmu.Store()
    store.commit(12, 26, -8 & 0xFF, 8, 0x5D, 43, 41)
    return store


def test_branch_metric_chapter_example():
    target = (32 & 0xFF) | ((16 & 0xFF) << 8) | ((-8 & 0xFF) << 16)
    metrics = bmu.branch_metrics(45, 20, -38, chapter_store(), target, 0x582, False)
    assert metrics[24] == 57 and metrics[25] == 40
    euclid = bmu.branch_metrics(45, 20, -38, None, target, 0x582, True)
    assert euclid[24] == 30 and euclid[25] == 30


def test_quantize_chapter_example():
    values = bmu.quantize_context(0.41, -0.125, 1.5, 40.0, 25.0, (32, 16, -8), 12)
    assert values == (26, -8 & 0xFF, 8, 0x5D, 43, 41)


def test_branch_metrics_against_float():
    rng = np.random.default_rng(8)
    store = bmu.Store()
    for context in range(16):
        store.commit(context, *[int(v) & 0xFF for v in rng.integers(-128, 128, 2)],
                     int(rng.integers(0, 256)), int(rng.integers(0, 256)),
                     *[int(v) & 0x3FF for v in rng.integers(-512, 512, 2)])
    for _ in range(300):
        y, y1, y2 = (int(v) for v in rng.integers(-128, 128, 3))
        metrics = bmu.branch_metrics(y, y1, y2, store, 0x20, 0x382, False)
        for branch in range(32):
            context = branch >> 1
            filtered = math.floor((64 * y - store.p1[context] * y1 - store.p2[context] * y2)
                                  / 64 + 0.5)
            error = min(127, max(-127, filtered - store.tb[branch]))
            weight = (store.weight[context] & 15) / 2 ** (store.weight[context] >> 4)
            value = min(4095, store.add[context] + math.floor(weight * error * error))
            assert metrics[branch] == value


def test_acs_chapter_example():
    path = [0] * 16
    path[8] = 65530
    path[9] = 3
    metrics = [0] * 32
    metrics[24] = 57
    metrics[25] = 40
    new_path, decisions, deltas, _ = sova.acs_step(path, metrics, 2)
    assert decisions[12] == 1 and new_path[12] == 43 and deltas[12] == 2


def test_modulo_acs_matches_unbounded_viterbi():
    rng = np.random.default_rng(9)
    path = [int(v) for v in rng.integers(0, 1 << 16, 1)] * 16
    exact = [0] * 16
    for step in range(3000):
        metrics = [int(v) for v in rng.integers(0, 4096, 32)]
        if step % 7 == 0:
            metrics = [4095 if branch % 3 else 0 for branch in range(32)]
        path, decisions, deltas, best = sova.acs_step(path, metrics, 3)
        candidates = [(exact[((s & 7) << 1)] + metrics[2 * s],
                       exact[((s & 7) << 1) | 1] + metrics[2 * s + 1]) for s in range(16)]
        exact = [min(pair) if pair[1] != pair[0] else pair[0] for pair in candidates]
        for state, (zero, one) in enumerate(candidates):
            assert decisions[state] == (1 if one < zero else 0)
            assert deltas[state] == min(15, abs(zero - one) >> 3)
        assert best == exact.index(min(exact))
        assert max(exact) - min(exact) <= 4 * 4095
        for state in range(16):
            assert (path[state] - path[0]) % 65536 == (exact[state] - exact[0]) % 65536


def test_traceback_matches_float_viterbi():
    rng = np.random.default_rng(10)
    steps = 6000
    bits = rng.integers(0, 2, steps)
    target = (32, 20, -8)
    ideal = np.array(target[0] * (2 * bits - 1), float)
    ideal[1:] += target[1] * (2 * bits[:-1] - 1)
    ideal[2:] += target[2] * (2 * bits[:-2] - 1)
    y = np.clip(np.round(ideal + rng.normal(0, 14, steps)), -128, 127).astype(int)
    det_target = (32) | (20 << 8) | ((-8 & 0xFF) << 16)
    det_cfg = (5 << 8) | (8 << 4) | 4
    metrics, _, decisions = sova.sova_track([int(v) for v in y], [0] * steps, None,
                                            det_target, det_cfg, euclid=True)
    full = sova.viterbi(np.array(metrics, float))
    hard = np.array([bit for bit, _, _, _ in decisions])
    agree = np.count_nonzero(hard == full[:len(hard)])
    assert len(hard) == steps - sova.RELEASE
    assert agree >= len(hard) - 3
    rel = np.array([value for _, value, _, _ in decisions])
    wrong = hard != bits[:len(hard)]
    assert wrong.any() and rel[wrong].mean() < rel[~wrong].mean() - 5
    assert [value for _, _, value, _ in decisions] == [int(v) for v in y[:len(hard)]]


def test_noise_free_reliability_is_high():
    rng = np.random.default_rng(17)
    bits = rng.integers(0, 2, 800)
    det_target = 32 | (16 << 8)
    y = [int(v) for v in 32 * (2 * bits - 1) + np.concatenate([[0], 16 * (2 * bits[:-1] - 1)])]
    _, _, decisions = sova.sova_track(y, [0] * 800, None, det_target, (5 << 8) | (8 << 4) | 2,
                                      euclid=True)
    hard = [bit for bit, _, _, _ in decisions]
    assert hard[4:] == [int(v) for v in bits[4:len(hard)]]
    assert min(rel for _, rel, _, _ in decisions[8:]) >= 8


def test_saturation_helper():
    assert sat(700, 10) == 511 and sat(-700, 10) == -512
