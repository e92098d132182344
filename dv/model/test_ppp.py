"""Post-processor model against the chapter's examples and a brute-force
search that scores every placement from the squared errors themselves."""

import numpy as np

from rftmodel import ppp
from rftmodel.frm import PAR_CORRECTED, PAR_FAIL, PAR_NONE, PAR_OK, SEG_SYNC, CodewordBit

TAIL = 80
TRIBIT_ALT = 0x1_05_07
TRIBIT_SAME = 0x1_07_07


def event_register(mask, sign):
    return (1 << 16) | (sign << 8) | mask


def target_register(t0, t1, t2):
    return (t0 & 0xFF) | ((t1 & 0xFF) << 8) | ((t2 & 0xFF) << 16)


def ideal(bits, taps):
    """Ideal samples of ±1 bits, with −1 before the first bit."""
    padded = [-1, -1] + list(bits)
    return [taps[0] * padded[k + 2] + taps[1] * padded[k + 1] + taps[2] * padded[k]
            for k in range(len(bits))]


def make_decisions(decided, y, lead, rows):
    """Decisions of a stream whose codewords start at index lead, with
    framing parity from the decided bits."""
    items = []
    for index, (bit, sample) in enumerate(zip(decided, y)):
        word = None
        position = index - lead
        if 0 <= position < 64 * rows:
            row, bitpos = divmod(position, 64)
            word = CodewordBit(row, bitpos, bit, 9, 0, SEG_SYNC, PAR_NONE)
            if bitpos == 63:
                parity = sum(decided[lead + 64 * row:lead + 64 * row + 64]) % 2
                word.parity = PAR_FAIL if parity else PAR_OK
        items.append((bit, sample, word))
    return items


def run(decided, y, lead, rows, taps, cfg, events):
    assert len(decided) >= lead + 64 * rows + ppp.DELAY
    items = make_decisions(decided, y, lead, rows)
    return ppp.post_track(items, target_register(*taps), cfg, events)


def codewords(out, rows):
    words = [item for item in out if item[1] is not None]
    result = []
    for row in range(rows):
        cells = [word for _, word, _ in words if word.row == row]
        result.append(cells)
    return result, [code for _, _, codes in words for code in codes]


def test_chapter_energies():
    taps = (40, 32, 8)
    alt = ppp.ErrorEvent.from_register(TRIBIT_ALT)
    same = ppp.ErrorEvent.from_register(TRIBIT_SAME)
    assert ppp.energy(alt, taps) == 160
    assert ppp.energy(same, taps) == 928
    single = ppp.ErrorEvent.from_register(event_register(0x01, 0x01))
    assert ppp.energy(single, (32, 0, -32)) == 128


def noise_free_case(taps, written, flips):
    decided = list(written)
    for index in flips:
        decided[index] ^= 1
    y = ideal([2 * bit - 1 for bit in written], taps)
    return decided, y


def test_single_tribit_review_case():
    """g = (1, 0.8, 0.2) at A = 40, a tribit decided as +++ where −−− was
    written, with the +−+ tribit and a single error also in the list."""
    taps = (40, 32, 8)
    rng = np.random.default_rng(5)
    lead = 40
    written = [int(bit) for bit in rng.integers(0, 2, lead + 128 + TAIL)]
    for row in range(2):
        start = lead + 64 * row
        written[start + 63] = sum(written[start:start + 63]) % 2
    # −−− in row 1 at bit positions 20 to 22, decided +++
    start = lead + 64 + 20
    written[start - 1] = 1
    written[start:start + 3] = [0, 0, 0]
    written[start + 3] = 1
    written[lead + 64 + 63] = sum(written[lead + 64:lead + 127]) % 2
    decided, y = noise_free_case(taps, written, [start, start + 1, start + 2])
    events = [event_register(0x01, 0x01), event_register(0x01, 0x00), TRIBIT_ALT, TRIBIT_SAME]
    cfg = (1 << 16) | (2 << 8) | 100
    out = run(decided, y, lead, 2, taps, cfg, events)
    rows, raised = codewords(out, 2)
    assert [word.bit for word in rows[0]] == written[lead:lead + 64]
    assert [word.bit for word in rows[1]] == written[lead + 64:lead + 128]
    assert rows[1][63].parity == PAR_CORRECTED
    assert rows[0][63].parity == PAR_OK
    assert [word.rel for word in rows[1][20:23]] == [2, 2, 2]
    assert all(word.rel == 9 for index, word in enumerate(rows[1]) if index not in (20, 21, 22))
    assert raised == [ppp.EVT_PARITY_FAIL, ppp.EVT_CORRECTED]


def test_tribit_on_alternating_pattern():
    """The same place decided as +−+ where −+− was written: only the +−+
    event matches, and its energy is the small one."""
    taps = (40, 32, 8)
    lead = 16
    written = [1, 0] * 100
    written = written[:lead + 64 + TAIL]
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    start = lead + 31
    assert written[start:start + 3] == [0, 1, 0]
    decided, y = noise_free_case(taps, written, [start, start + 1, start + 2])
    cfg = (1 << 16) | (3 << 8) | 50
    out = run(decided, y, lead, 1, taps, cfg, [TRIBIT_SAME, TRIBIT_ALT])
    rows, raised = codewords(out, 1)
    assert [word.bit for word in rows[0]] == written[lead:lead + 64]
    assert rows[0][63].parity == PAR_CORRECTED
    assert raised == [ppp.EVT_PARITY_FAIL, ppp.EVT_CORRECTED]


def test_no_event_above_threshold_keeps_failure():
    taps = (32, 0, -32)
    rng = np.random.default_rng(11)
    lead = 20
    written = [int(bit) for bit in rng.integers(0, 2, lead + 64 + TAIL)]
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    decided, y = noise_free_case(taps, written, [lead + 40])
    # Only tribits in the list: every placement that covers the wrong bit also
    # flips two right ones and scores below zero, so THRESH = 0 refuses them.
    tribits = [event_register(0x07, signs) for signs in range(8)]
    out = run(decided, y, lead, 1, taps, (1 << 16) | 0, tribits)
    rows, raised = codewords(out, 1)
    assert [word.bit for word in rows[0]] == decided[lead:lead + 64]
    assert rows[0][63].parity == PAR_FAIL
    assert raised == [ppp.EVT_PARITY_FAIL]
    # the single error itself scores its energy, 128, above -THRESH
    single = [event_register(0x01, 0x01), event_register(0x01, 0x00)]
    out = run(decided, y, lead, 1, taps, (1 << 16) | 0, single)
    rows, raised = codewords(out, 1)
    assert [word.bit for word in rows[0]] == written[lead:lead + 64]
    assert rows[0][63].parity == PAR_CORRECTED


def test_event_never_crosses_a_codeword_boundary():
    """A tribit over bits 62 and 63 of row 0 and bit 0 of row 1: row 0 keeps
    even parity and row 1 may only be corrected inside itself."""
    taps = (40, 32, 8)
    rng = np.random.default_rng(3)
    lead = 24
    written = [int(bit) for bit in rng.integers(0, 2, lead + 128 + TAIL)]
    for row in range(2):
        start = lead + 64 * row
        written[start + 63] = sum(written[start:start + 63]) % 2
    first = lead + 62
    flips = [first, first + 1, first + 2]
    decided, y = noise_free_case(taps, written, flips)
    tribits = [event_register(0x07, sum(decided[first + 2 - n] << n for n in range(3)))]
    out = run(decided, y, lead, 2, taps, (1 << 16) | 10, tribits)
    rows, raised = codewords(out, 2)
    assert [word.bit for word in rows[0]] == decided[lead:lead + 64]
    assert rows[0][63].parity == PAR_OK
    assert [word.bit for word in rows[1]] == decided[lead + 64:lead + 128]
    assert rows[1][63].parity == PAR_FAIL
    assert raised == [ppp.EVT_PARITY_FAIL]


def test_delay_is_68_decisions():
    taps = (40, 32, 8)
    lead = 5
    written = [1, 1, 0, 0] * 40
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    decided, y = noise_free_case(taps, written, [])
    items = make_decisions(decided, y, lead, 1)
    out = ppp.post_track(items, target_register(*taps), 1 << 16, [])
    indices = [index for index, word, _ in out if word is not None]
    assert indices == [lead + bitpos + ppp.DELAY for bitpos in range(64)]
    assert all(index >= ppp.DELAY for index, _, _ in out)


def brute_force_best(decided, y, taps, start, events):
    """Best placement in the codeword at start from exact squared errors:
    (metric in 64ths, event index, newest decision) or None."""
    bipolar = [2 * bit - 1 for bit in decided]
    base = ideal(bipolar, taps)
    best = None
    for bitpos in range(64):
        j = start + bitpos
        candidates = []
        for index, register in enumerate(events):
            event = ppp.ErrorEvent.from_register(register)
            if not event.usable or bitpos < event.span:
                continue
            if any(bipolar[j - n] != sigma for n, sigma in event.flips()):
                continue
            changed = list(bipolar)
            for n, _ in event.flips():
                changed[j - n] = -changed[j - n]
            after = ideal(changed, taps)
            window = range(j - 7, min(len(y), j + 3))
            gain = sum((y[k] - base[k]) ** 2 - (y[k] - after[k]) ** 2 for k in window)
            candidates.append((gain / 64, index, j))
        if candidates:
            top = max(candidates, key=lambda item: (item[0], -item[1]))
            if best is None or top[0] > best[0]:
                best = top
    return best


def test_dominant_events_against_brute_force():
    """Random codewords with one written error event each, a list of the
    dominant events of each target, and noise. Whenever the exact metrics
    are not within rounding of each other, the model corrects exactly like
    the brute-force search."""
    rng = np.random.default_rng(2026)
    targets = [(40, 32, 8), (32, 0, -32), (36, 18, -6), (30, 24, 12)]
    events = [event_register(0x01, 0x01), event_register(0x01, 0x00),
              event_register(0x07, 0x05), event_register(0x07, 0x02),
              event_register(0x07, 0x07), event_register(0x07, 0x00),
              event_register(0x1F, 0x15), event_register(0x1F, 0x0A)]
    compared = 0
    for taps in targets:
        for trial in range(40):
            lead = 30
            rows = 1
            written = [int(bit) for bit in rng.integers(0, 2, lead + 64 + TAIL)]
            written[lead + 63] = sum(written[lead:lead + 63]) % 2
            y_clean = ideal([2 * bit - 1 for bit in written], taps)
            y = [int(np.clip(round(value + rng.normal(0, 6)), -128, 127)) for value in y_clean]
            register = events[int(rng.integers(0, len(events)))]
            event = ppp.ErrorEvent.from_register(register)
            place = lead + int(rng.integers(event.span, 64))
            decided = list(written)
            for n, _ in event.flips():
                decided[place - n] ^= 1
            out = run(decided, y, lead, rows, taps, (1 << 16) | (1 << 8) | 4, events)
            cells, _ = codewords(out, rows)
            model_bits = [word.bit for word in cells[0]]
            best = brute_force_best(decided, y, taps, lead, events)
            # Q and E floor, so a metric can be up to one unit per flip plus
            # one below the exact value; leave out near ties
            if best is None or best[0] <= 4 + 6:
                continue
            runner = second_best(decided, y, taps, lead, events, best)
            if runner is not None and best[0] - runner < 12:
                continue
            expected = list(decided[lead:lead + 64])
            for n, _ in ppp.ErrorEvent.from_register(events[best[1]]).flips():
                expected[best[2] - n - lead] ^= 1
            assert model_bits == expected, (taps, trial)
            assert cells[0][63].parity == PAR_CORRECTED
            compared += 1
    assert compared >= 100


def second_best(decided, y, taps, start, events, best):
    """Exact metric of the best placement that is not the given one."""
    bipolar = [2 * bit - 1 for bit in decided]
    base = ideal(bipolar, taps)
    result = None
    for bitpos in range(64):
        j = start + bitpos
        for index, register in enumerate(events):
            event = ppp.ErrorEvent.from_register(register)
            if (index, j) == (best[1], best[2]):
                continue
            if not event.usable or bitpos < event.span:
                continue
            if any(bipolar[j - n] != sigma for n, sigma in event.flips()):
                continue
            changed = list(bipolar)
            for n, _ in event.flips():
                changed[j - n] = -changed[j - n]
            after = ideal(changed, taps)
            window = range(j - 7, min(len(y), j + 3))
            gain = sum((y[k] - base[k]) ** 2 - (y[k] - after[k]) ** 2 for k in window) / 64
            if result is None or gain > result:
                result = gain
    return result


class FixedRegisters:
    def __init__(self, values):
        self.values = values

    def value(self, offset, cycle):
        return self.values.get(offset, 0)


def lane_case(cfg):
    """Decisions of one slot as framing hands them over, one every four
    cycles, with a single error in row 0 and a disabled slot after it."""
    taps = (32, 0, -32)
    rng = np.random.default_rng(8)
    lead = 12
    written = [int(bit) for bit in rng.integers(0, 2, lead + 64 + TAIL)]
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    decided, y = noise_free_case(taps, written, [lead + 17])
    items = make_decisions(decided, y, lead, 1)
    decisions = {0: [(100 + 4 * index, bit, sample, word)
                     for index, (bit, sample, word) in enumerate(items)]}
    decisions[0].append((100 + 4 * len(items), None, None, None))
    registers = {ppp_register: 0 for ppp_register in range(0x40, 0x60, 4)}
    registers[0x20] = cfg
    registers[0x40] = event_register(0x01, 0x01)
    registers[0x44] = event_register(0x01, 0x00)
    unit = ppp.PostProcessor(1, lambda slot: FixedRegisters({0x48: target_register(*taps)}),
                             lambda offset, cycle: registers.get(offset, 0))
    return unit.run(decisions), decisions, written, decided, lead


def test_disabled_unit_passes_words_one_cycle_later():
    (words, raised), decisions, _, decided, lead = lane_case(0x0000_0F7F)
    sent = [(cycle, word) for cycle, _, _, word in decisions[0] if word is not None]
    assert [(cycle + 1, word) for cycle, word in sent] == words[0]
    assert [word.bit for _, word in words[0]] == decided[lead:lead + 64]
    assert raised[0] == []


def test_enabled_unit_corrects_and_leaves_68_decisions_later():
    (words, raised), decisions, written, _, lead = lane_case((1 << 16) | (5 << 8) | 20)
    assert [word.bit for _, word in words[0]] == written[lead:lead + 64]
    assert words[0][0][0] == decisions[0][lead + ppp.DELAY][0] + ppp.LATENCY
    assert [word.rel for _, word in words[0]].count(5) == 1
    assert words[0][63][1].parity == PAR_CORRECTED
    assert [code for _, code in raised[0]] == [ppp.EVT_PARITY_FAIL, ppp.EVT_CORRECTED]


def test_tribit_wins_over_a_correct_bit_with_a_small_gain():
    """The review case at A = 32, target (32, 0, -32): a tribit error and,
    elsewhere in the codeword, a correct bit whose single flip also scores a
    small gain. The tribit is corrected and the correct bit is left alone."""
    taps = (32, 0, -32)
    rng = np.random.default_rng(17)
    lead = 20
    written = [int(bit) for bit in rng.integers(0, 2, lead + 64 + TAIL)]
    start = lead + 10
    written[start:start + 3] = [1, 0, 1]
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    decided, y = noise_free_case(taps, written, [start, start + 1, start + 2])
    # push y at a correct bit part of the way towards its flipped value
    spot = lead + 40
    sigma = 2 * decided[spot] - 1
    y[spot] += int(-2 * sigma * taps[0] * 0.6)
    y[spot + 2] += int(-2 * sigma * taps[2] * 0.6)
    single = [event_register(0x01, 0x01), event_register(0x01, 0x00)]
    tribits = [event_register(0x07, sum(decided[start + 2 - n] << n for n in range(3)))]
    events = single + tribits
    best = brute_force_best(decided, y, taps, lead, events)
    assert best[1] == 2
    assert second_best(decided, y, taps, lead, events, best) > 0
    out = run(decided, y, lead, 1, taps, (1 << 16) | (4 << 8), events)
    rows, raised = codewords(out, 1)
    assert [word.bit for word in rows[0]] == written[lead:lead + 64]
    assert rows[0][spot - lead].rel == 9
    assert raised == [ppp.EVT_PARITY_FAIL, ppp.EVT_CORRECTED]


def test_erased_or_frozen_codeword_is_never_corrected():
    """The chapter's example: bit 50 of a codeword carries ERASE and a single
    error sits at bit 20, so it leaves with PAR_FAIL and the error in place.
    FREEZE does the same, and SLIP does not stop the correction."""
    taps = (40, 32, 8)
    rng = np.random.default_rng(7)
    lead = 40
    written = [int(bit) for bit in rng.integers(0, 2, lead + 64 + TAIL)]
    written[lead + 63] = sum(written[lead:lead + 63]) % 2
    wrong = lead + 20
    decided, y = noise_free_case(taps, written, [wrong])
    events = [event_register(0x01, 0x01), event_register(0x01, 0x00)]
    cfg = (1 << 16) | (2 << 8) | 100
    for flag, corrected in ((ppp.FLAG_ERASE, False), (ppp.FLAG_FREEZE, False), (4, True)):
        items = make_decisions(decided, y, lead, 1)
        items[lead + 50][2].flags = flag
        out = ppp.post_track(items, target_register(*taps), cfg, events)
        rows, raised = codewords(out, 1)
        if corrected:
            assert [word.bit for word in rows[0]] == written[lead:lead + 64]
            assert raised == [ppp.EVT_PARITY_FAIL, ppp.EVT_CORRECTED]
        else:
            assert rows[0][20].bit == decided[wrong] != written[wrong]
            assert rows[0][63].parity == PAR_FAIL
            assert raised == [ppp.EVT_PARITY_FAIL]
