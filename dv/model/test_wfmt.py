"""Write formatter model against the chapter's examples and the sector layout
that the framing model reads."""

import numpy as np

from rftmodel import regmap, wfmt
from rftmodel.frm import mark_length


def layout(**changes):
    values = dict(pre_len=64, sync_pattern=0xB4D28E5A, sync_len=32, train_len=0, codewords=6,
                  resync_pattern=0xE8B3, resync_len=16, every=2, post_len=40)
    values.update(changes)
    return wfmt.Layout(**values)


def test_chapter_sector_length():
    example = layout()
    assert wfmt.sector_length(example) == 864
    assert len(example.cells()) == 864
    for changes in ({"codewords": 0}, {"every": 0}, {"train_len": 48, "codewords": 5},
                    {"every": 1, "codewords": 1}, {"pre_len": 0, "post_len": 0}):
        other = layout(**changes)
        assert len(other.cells()) == wfmt.sector_length(other)


def test_marks_tone_and_training():
    bits, _ = wfmt.format_sector(layout(train_len=20, codewords=3), [0] * 200)
    assert bits[:8] == [1, 1, 0, 0, 1, 1, 0, 0]
    assert bits[256:288] == [(0xB4D28E5A >> (31 - i)) & 1 for i in range(32)]
    lfsr = 0x7F
    for index in range(20):
        assert bits[288 + index] == (lfsr >> 6) & 1
        lfsr = ((lfsr << 1) | (((lfsr >> 6) ^ (lfsr >> 5)) & 1)) & 0x7F
    mark = 288 + 20 + 128
    assert bits[mark:mark + 16] == [(0xE8B3 >> (15 - i)) & 1 for i in range(16)]


def test_payload_order_and_parity():
    rng = np.random.default_rng(4)
    data = [int(byte) for byte in rng.integers(0, 256, 48)]
    bits, padded = wfmt.format_sector(layout(codewords=6, every=0), wfmt.stream_bits(data))
    assert not padded
    start = 256 + 32
    row0 = bits[start:start + 64]
    row1 = bits[start + 64:start + 128]
    assert row0[:56] == [(data[i // 8] >> (i % 8)) & 1 for i in range(56)]
    assert row0[56:63] == [(data[7] >> i) & 1 for i in range(7)]
    assert row1[0] == (data[7] >> 7) & 1
    for row in range(6):
        assert sum(bits[start + 64 * row:start + 64 * row + 64]) % 2 == 0


def test_precompensation_examples_and_every_pattern():
    wr_cfg = (1 << 0) | (2 << 3) | (5 << 6) | (7 << 9)
    codes = wfmt.precomp_codes([0, 0, 0, 1, 1, 0], wr_cfg)
    assert codes == [0, 0, 0, 1, 0, 1]
    codes = wfmt.precomp_codes([0, 0, 0, 1, 0, 1, 0], wr_cfg)
    assert codes[3] == 2 and codes[4] == 7 and codes[5] == 7
    # every transition neighbourhood, against the per-frame path
    for pattern in range(1 << 9):
        bits = [(pattern >> i) & 1 for i in range(9)]
        track = wfmt.WriteTrack()
        track.cells = [(wfmt.FIXED, bit) for bit in bits]
        track.layout = layout()
        track.wr_cfg = wr_cfg
        track.writing = True
        sent = []
        for _ in range(len(bits) + 2):
            cell, _, _ = track.frame(wfmt.ONE_FRAME)
            if cell is not None:
                sent.append(cell)
        assert [code for _, code in sent] == wfmt.precomp_codes(bits, wr_cfg)
        assert [bit for bit, _ in sent] == bits
        assert not track.writing and not track.gate


def test_tick_frames():
    for period in (0x855555, 0x215555, 0x400000, 0x200000, 0x100000):
        track = wfmt.WriteTrack()
        track.cells = [(wfmt.FIXED, 0)] * 30
        track.layout = layout()
        track.writing = True
        frames = []
        for frame in range(1, 200):
            before = track.ticks
            track.frame(period)
            if track.ticks > before:
                frames.append(frame)
            if not track.writing:
                break
        assert frames == [wfmt.tick_frame(n, period) for n in range(len(frames))]
        assert len(frames) == 32


class Registers:
    def __init__(self, values, writes=()):
        self.values = dict(values)
        self.writes = sorted(writes)

    def value(self, offset, cycle):
        result = self.values.get(offset, 0)
        for at, write_offset, data in self.writes:
            if at <= cycle and write_offset == offset:
                result = data
        return result


def writer_case(data, gaps, codewords=3, period=0x300000):
    """One slot writing a sector, with the byte source idle for the given
    (first, last) cycle ranges."""
    base = {regmap.WR_CFG: (8 << 16) | (4 << 24) | (3 << 3), regmap.WR_PERIOD: period,
            regmap.SYNC_PATTERN: 0xB4D28E5A, regmap.SYNC_CFG: 32, regmap.RESYNC_PATTERN: 0xE8B3,
            regmap.RESYNC_CFG: (1 << 16) | 16, regmap.SECTOR_CFG: codewords}
    regs = Registers(base, [(10, regmap.TRK_CTRL, 1 << regmap.CTRL_WRITE_EN)])
    stream = []
    index = 0
    for cycle in range(12000):
        if index < len(data) and not any(first <= cycle <= last for first, last in gaps):
            stream.append((cycle, 1, 0, data[index], int(index == len(data) - 1)))
    writer = wfmt.Writer(1, lambda slot: regs, lambda slot: [])

    # the source moves on only when a byte was taken, so rerun until the
    # offered bytes follow the model's own ready cycles
    def offered(ready):
        rows = []
        position = 0
        for cycle in range(12000):
            if position >= len(data) or any(first <= cycle <= last for first, last in gaps):
                continue
            rows.append((cycle, 1, 0, data[position], int(position == len(data) - 1)))
            if cycle in ready:
                position += 1
        return rows

    ready = set()
    for _ in range(4):
        result = writer.run(lambda slot: offered(ready), 0, 11999)[0]
        if set(result[3]) == ready:
            break
        ready = set(result[3])
    return result, base


def test_writer_matches_sector_without_underrun():
    rng = np.random.default_rng(9)
    data = [int(byte) for byte in rng.integers(0, 256, (63 * 3 + 7) // 8)]
    (strobes, gates, events, ready), base = writer_case(data, [])
    expected, padded = wfmt.format_sector(
        wfmt.Layout.from_registers(lambda offset: base.get(offset, 0)), wfmt.stream_bits(data))
    assert not padded and not events
    assert [bit for _, bit, _ in strobes] == expected
    assert [code for _, _, code in strobes] == wfmt.precomp_codes(expected, base[regmap.WR_CFG])
    assert gates[0] == (strobes[0][0], 1) and gates[-1][1] == 0 and len(gates) == 2
    assert all((cycle + 1) % 4 == 0 for cycle in ready)
    assert all(b[0] - a[0] >= 4 for a, b in zip(strobes, strobes[1:]))


def test_underrun_pads_the_codeword_and_counts_once():
    rng = np.random.default_rng(10)
    data = [int(byte) for byte in rng.integers(0, 256, (63 * 3 + 7) // 8)]
    # the source stops for a long stretch inside codeword 2
    (strobes, _, events, _), base = writer_case(data, [(1200, 2400)])
    assert len(events) == 1
    bits = [bit for _, bit, _ in strobes]
    sector = wfmt.Layout.from_registers(lambda offset: base.get(offset, 0))
    matches = [(row, point) for row in range(3) for point in range(1, 63)
               if wfmt.format_sector(sector, wfmt.stream_bits(data), {row: point})[0] == bits]
    assert matches, "no padding point gives the written bits"
    start = 32 + 32
    for row in range(3):
        assert sum(bits[start + 80 * row:start + 80 * row + 64]) % 2 == 0
