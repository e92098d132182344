"""Offset code of the front end against hand-worked values of its chapter's
band rule, c' = c while c*2^16 - H <= E' < (c+1)*2^16 + H, else E' >> 16."""

import pytest

from rftmodel import fe, regmap
from rftmodel.lane import RegisterTiming, run_lane

CODE = 1 << 16
ENABLE = 1 << regmap.CTRL_ENABLE
DC_LOOP = 1 << regmap.CTRL_DC_LOOP_EN
HOLD = 1 << regmap.CTRL_ADAPT_HOLD
# DO_THRESH = 0, so a small input never counts as a dropout
NO_DROPOUT = 0x42000


def hyst(value):
    return value << 4


def views(values):
    def lookup(offset):
        return values.get(offset, regmap.TRACK_RESET[offset])
    return {stage: lookup for stage in range(1, 5)}


# band test

@pytest.mark.parametrize("estimate,code", [
    (188416, 3),   # 2.875 codes, the band's lower edge
    (188415, 2),
    (270335, 3),   # just below 4.125 codes
    (270336, 4),   # 4.125 codes, the upper edge is open
    (275251, 4),   # 4.2 codes
])
def test_chapter_example_from_code_3(estimate, code):
    # OFS_HYST = 2 gives H = 1/8 code
    assert fe.offset_band(3, estimate, 2) == code


@pytest.mark.parametrize("estimate,code", [(253952, 4), (253951, 3)])
def test_chapter_example_back_below_3_875(estimate, code):
    assert fe.offset_band(4, estimate, 2) == code


def test_no_hysteresis_is_the_integer_part():
    for estimate in (-CODE - 1, -CODE, -1, 0, CODE - 1, CODE, 5 * CODE + 7):
        for code in (-2, -1, 0, 1, 5):
            assert fe.offset_band(code, estimate, 0) == estimate >> 16


def test_negative_estimates_floor():
    # H = 1/16 code below code 0 is -4096, one unit further gives -1
    assert fe.offset_band(0, -4096, 1) == 0
    assert fe.offset_band(0, -4097, 1) == -1
    assert fe.offset_band(-1, 4095, 1) == -1
    assert fe.offset_band(-1, 4096, 1) == 0


# one word

def test_rounding_takes_the_residual_against_the_code():
    # E = 4.1 codes (268698) under code 3: r = 72090, rh = 176948 >> 16 = 2,
    # so x = 20 gives xd = xq = 38 and E' = 268698 + 38 * 2^5 = 269914,
    # still below 4.125 codes. The next word gives the same xq and
    # E' = 271130, past the band, so c' = 4. With r = 8986 the third word has
    # rh = 50740 >> 16 = 0, xq = 40 and E' = 272410.
    regs = views({regmap.TRK_CTRL: ENABLE | DC_LOOP, regmap.FE_DC: 0xA00,
                  regmap.AGC_LOOP: hyst(2)})
    state = fe.TrackState(estimate=268698, code=3)
    seen = []
    for _ in range(3):
        xq, flags, _, state = fe.condition(state, 20, regs, False)
        seen.append((xq, flags, state.estimate, state.code))
    assert seen == [(38, 0, 269914, 3), (38, 0, 271130, 4), (40, 0, 272410, 4)]


@pytest.mark.parametrize("hyst_field,code", [(3, 4), (0, 3)])
def test_held_word_takes_the_band_test(hyst_field, code):
    # chapter example: c = 4 and E = 3.9 codes (255590) held. The band of
    # OFS_HYST = 3 starts at 249856 and keeps 4, that of 0 starts at 262144
    # and gives E >> 16 = 3. The word's own rh comes from the old code:
    # r = -6554, rh = 19660 >> 16 = 0, so x = 10 gives xq = 20.
    regs = views({regmap.TRK_CTRL: ENABLE | DC_LOOP | HOLD, regmap.AGC_LOOP: hyst(hyst_field)})
    out, _, _, state = fe.condition(fe.TrackState(estimate=255590, code=4), 10, regs, False)
    assert (out, state.estimate, state.code) == (20, 255590, code)


def test_code_3_shifts_the_next_rounding():
    # after the move to c = 3 the residual of E = 255590 is 58982, so
    # rh = 150732 >> 16 = 2 and x = 10 gives xd = 18
    regs = views({regmap.TRK_CTRL: ENABLE | DC_LOOP | HOLD})
    xq, _, _, state = fe.condition(fe.TrackState(estimate=255590, code=3), 10, regs, False)
    assert (xq, state.code) == (18, 3)


@pytest.mark.parametrize("x,window,dropout", [(127, False, False), (-128, False, False),
                                              (10, True, False), (0, False, True)])
def test_flagged_words_hold_and_take_the_band_test(x, window, dropout):
    # saturation, a frame error and a dropout in progress (the envelope is
    # still zero) hold E = 3.9 codes, outside the band of code 4 at H = 0
    regs = views({regmap.TRK_CTRL: ENABLE | DC_LOOP})
    before = fe.TrackState(estimate=255590, code=4, dropout=dropout)
    _, flags, _, state = fe.condition(before, x, regs, window)
    assert flags == fe.FLAG_ERASE | fe.FLAG_FREEZE
    assert (state.estimate, state.code) == (255590, 3)


def test_loop_off_loads_ofs_init_as_the_code():
    regs = views({regmap.TRK_CTRL: ENABLE, regmap.FE_DC: 0xAFE, regmap.AGC_LOOP: hyst(3)})
    _, _, _, state = fe.condition(fe.TrackState(estimate=255590, code=4), 10, regs, False)
    assert (state.estimate, state.code) == (-2 * CODE, -2)


def test_fe_track_starts_from_ofs_init():
    # OFS_INIT = 4 with the loop on and x = -1: r = 0 gives rh = 0, so every
    # word adds -2 * 2^5 = -64, and the 3/16 band keeps code 4 down to
    # 249856, that is for 192 words
    registers = {regmap.TRK_CTRL: ENABLE | DC_LOOP, regmap.FE_DC: 0xA04,
                 regmap.AGC_LOOP: hyst(3), regmap.FE_DROPOUT: NO_DROPOUT}
    codes = [code for _, _, _, code in fe.fe_track([-1] * 200, registers)]
    assert codes[:192] == [4] * 192
    assert codes[192:] == [3] * 8


# lane: register timing and the AFE bus

def test_lowered_hysteresis_moves_a_held_code_in_the_next_slot():
    # Track 0 is enabled in cycle 20, runs from OFS_INIT = 4 on x = -1 and
    # is held after 40 words at E = 4 codes - 40 * 64 = 259584, inside the
    # 3/16 band of code 4. A write
    # of OFS_HYST = 0 is seen in stage 4 from its cycle on, so the first word
    # of track 0 whose stage 4 is at or after it leaves with code 3, and the
    # AFE bus sends 3 one cycle after that word leaves.
    ctrl = ENABLE | DC_LOOP
    replay = regmap.RegisterReplay(1, 4, 10, [
        (0, regmap.FE_DC, 0xA04), (0, regmap.FE_DROPOUT, NO_DROPOUT),
        (0, regmap.AGC_LOOP, hyst(3)), (20, regmap.TRK_CTRL, ctrl)])
    adc = [(cycle, -1, int(cycle % 4 == 3)) for cycle in range(400)]
    words = fe.FrontEnd(4, lambda slot: replay.track(0, slot)).run(adc)
    track = [word for word in words if word.slot == 0 and word.valid]
    hold_at = track[40].cycle - 1
    replay.write(hold_at, regmap.TRK_CTRL, ctrl | HOLD)
    narrow_at = track[60].cycle - 1
    replay.write(narrow_at, regmap.AGC_LOOP, 0)

    streams = run_lane(adc, replay, 0, RegisterTiming())
    track = [word for word in streams.fe if word.slot == 0]
    moved = [word for word in track if word.cycle - 1 >= narrow_at]
    kept = [word for word in track if hold_at <= word.cycle - 1 < narrow_at]
    assert kept and {word.ofs_code for word in kept} == {4}
    assert moved[0].cycle == narrow_at + 1 and moved[0].valid
    assert {word.ofs_code for word in moved} == {3}
    # The first slot after reset sends OFS_INIT in cycle 5. The gain unit
    # sees ENABLE rise in the slot of cycle 20 and sends an update in cycle
    # 21. After that the move is the only one.
    updates = [(update.cycle, update.offset) for update in streams.afe if update.slot == 0]
    assert updates == [(5, 4), (21, 4), (narrow_at + 2, 3)]


def test_invalid_word_takes_the_band_test():
    # 398 ADC cycles leave one invalid word of track 0 after the dump's end.
    # Its E of 4 codes - 64 per valid word stays in the 3/16 band of code 4
    # until a write of OFS_HYST = 0 that only this word sees in stage 4.
    ctrl = ENABLE | DC_LOOP
    replay = regmap.RegisterReplay(1, 4, 10, [
        (0, regmap.FE_DC, 0xA04), (0, regmap.FE_DROPOUT, NO_DROPOUT),
        (0, regmap.AGC_LOOP, hyst(3)), (20, regmap.TRK_CTRL, ctrl)])
    adc = [(cycle, -1, int(cycle % 4 == 3)) for cycle in range(398)]
    words = [word for word in fe.FrontEnd(4, lambda slot: replay.track(0, slot)).run(adc)
             if word.slot == 0]
    last = words[-1]
    valid = [word for word in words if word.valid]
    assert not last.valid and 4 < len(valid) < 192
    replay.write(last.cycle - 1, regmap.AGC_LOOP, 0)
    words = [word for word in fe.FrontEnd(4, lambda slot: replay.track(0, slot)).run(adc)
             if word.slot == 0]
    assert {word.ofs_code for word in words if word.valid} == {4}
    assert words[-1].ofs_code == 3
