"""Servo model against the geometry of the servo format: ideal stripes read
at several speeds in both directions, LPOS words, missing bursts and a speed
ramp, built here from the stripe table of the servo chapter."""

import math
from fractions import Fraction

import numpy as np
import pytest

from rftmodel import servo

TAN = math.tan(math.radians(6.0))
UM_PER_SAMPLE = 1e6 / servo.HEAD_RATE  # tape travel per head sample at 1 m/s
BURSTS = (("A", 0.0, 5, 1), ("B", 50.0, 5, -1), ("C", 100.0, 4, 1), ("D", 150.0, 4, -1))
LEAD = 30.0


def stripe_centres(frames, y, bits=(), missing=()):
    """(frame, burst, stripe, centre) of every stripe, in um of tape."""
    stripes = []
    for frame in range(frames):
        bit = bits[frame] if frame < len(bits) else 0
        for name, start, size, kind in BURSTS:
            if (frame, name) in missing:
                continue
            for index in range(1, size + 1):
                centre = 200.0 * frame + start + 5.0 * (index - 1) + kind * y * TAN
                if name in "AB" and index in (2, 4):
                    apart = -0.25 if index == 2 else 0.25
                    centre += apart if bit else -apart
                stripes.append((frame, name, index, centre))
    return stripes


def tape_positions(frames, speeds, reverse):
    """Reader position per head sample for a speed profile over tape
    position (speeds is a function of x in um)."""
    positions = [-LEAD]
    end = 200.0 * frames + LEAD
    while positions[-1] < end:
        positions.append(positions[-1] + speeds(positions[-1]) * UM_PER_SAMPLE)
    x = np.array(positions)
    return (200.0 * frames - x) if reverse else x


def readback(x, stripes, amplitude=90.0, pw50=0.6, width=2.1, noise=0.0, seed=1):
    signal = np.zeros(len(x))
    reverse = x[-1] < x[0]
    order = -x if reverse else x
    reach = 40.0 * pw50
    for _, _, _, centre in stripes:
        for edge, sign in ((centre - width / 2, 1.0), (centre + width / 2, -1.0)):
            low, high = sorted((edge - reach, edge + reach), key=lambda v: -v if reverse else v)
            first = np.searchsorted(order, -low if reverse else low)
            last = np.searchsorted(order, -high if reverse else high)
            z = (x[first:last] - edge) * 2.0 / pw50
            signal[first:last] += sign / (1.0 + z ** 2)
    signal = amplitude * signal
    if noise:
        signal += noise * np.random.default_rng(seed).standard_normal(len(x))
    return np.clip(np.round(signal), -128, 127).astype(np.int64)


def run_head(samples, head=0, reverse=False, writes=(), exact=True):
    port = np.zeros(4 * len(samples), dtype=np.int64)
    port[head::4] = samples
    log = [(0, head, offset, value) for offset, value in writes]
    log.append((0, head, servo.CTRL, 1 | (2 if reverse else 0)))
    results, _ = servo.run_model(port, log, exact=exact)
    assert len(results[head].runs) == 1
    return results[head].runs[0]


def crossing_samples(x, centre, reverse):
    """Head sample at which the reader passes a tape position."""
    order = x if not reverse else -x
    target = centre if not reverse else -centre
    return float(np.interp(target, order, np.arange(len(x))))


def pitch_samples(speed):
    return 5.0 / (speed * UM_PER_SAMPLE)


@pytest.mark.parametrize("speed,reverse,y", [(1.0, False, -30.0), (1.0, True, 12.0),
                                             (4.0, False, 0.0), (4.0, True, -17.5),
                                             (12.0, False, 35.0), (12.0, True, -40.0)])
def test_position_and_speed_from_geometry(speed, reverse, y):
    frames = 24
    x = tape_positions(frames, lambda _: speed, reverse)
    stripes = stripe_centres(frames, y)
    writes = [(servo.PITCH_INIT, int(pitch_samples(speed)))]
    run = run_head(readback(x, stripes, noise=0.5), reverse=reverse, writes=writes)
    records = run.records
    # the group that locks gives no record, so at most two frames are lost
    assert len(records) >= frames - 3
    ac_samples = 100.0 / (speed * UM_PER_SAMPLE)
    for number, record in enumerate(records):
        fields = servo.decode_record(record.value)
        assert fields["frame"] == number
        assert fields["lock"] and not fields["bad"]
        assert fields["pes1_valid"] and fields["pes2_valid"]
        # PES is K (r - R0) with the chapter's reset K of -7611/4096 um per 1/65536 of r
        assert abs(fields["pes1"] / 256.0 - y) < 0.1
        assert abs(fields["pes2"] / 256.0 - y) < 0.1
        assert abs(fields["speed"] / 4.0 - ac_samples) < 0.5
        assert fields["lpos_bit"] == 0 and not fields["lpos_erased"]


def test_ratio_and_pes_arithmetic():
    """r from N and D, PES with a changed gain and offset."""
    speed, y = 6.0, 22.0
    frames = 10
    x = tape_positions(frames, lambda _: speed, False)
    k, r0 = 3000, 0x7000
    run = run_head(readback(x, stripe_centres(frames, y)),
                   writes=[(servo.PES_K, k), (servo.PES_R0, r0)])
    ratio = (50.0 - 2.0 * y * TAN) / 100.0 * 65536.0
    for record in run.records:
        expected = (ratio - r0) * k / 4096.0
        assert abs(record.pes1 - expected) <= 2 + abs(k) / 4096.0 * 20
        # the chapter's formulas from the frame's sums, with exact fractions
        n1, d1, n2, d2, _, _ = record.sums
        for pes, num, den in ((record.pes1, n1, d1), (record.pes2, n2, d2)):
            r = Fraction(num * 65536, den).__floor__()
            assert pes == max(-32768, min(32767, math.floor(Fraction((r - r0) * k, 4096))))
        assert record.speed == min(d1 // 128, 0xFFFF)
    # saturation both ways
    samples = readback(x, stripe_centres(frames, y))
    for r0, limit in ((0, 32767), (0xFFFF, -32768)):
        run = run_head(samples, writes=[(servo.PES_K, 0x7FFF), (servo.PES_R0, r0)])
        assert run.records and all(record.pes1 == limit for record in run.records)


def test_stripe_times_do_not_depend_on_smoothing():
    """Stripe times against the true crossing of the stripe centre, for
    speeds that settle on each D, so the (2^D - 1)/2 correction is checked."""
    for speed, d in ((12.0, 0), (4.0, 1), (2.0, 2), (1.0, 3)):
        frames = 6
        x = tape_positions(frames, lambda _: speed, False)
        stripes = stripe_centres(frames, 0.0)
        run = run_head(readback(x, stripes), writes=[(servo.PITCH_INIT, int(pitch_samples(speed)))])
        assert run.d == d
        truth = np.array([crossing_samples(x, centre, False) for *_, centre in stripes])
        errors = []
        for _, s in run.stripes[-20:]:
            time = s / 128.0
            errors.append(np.min(np.abs(truth - time)))
        assert max(errors) < 0.1 * 2 ** d, (speed, max(errors))


def lpos_bits(word, sync=0xE8):
    return [(sync >> (7 - i)) & 1 for i in range(8)] + [(word >> (27 - i)) & 1 for i in range(28)]


@pytest.mark.parametrize("reverse", [False, True])
def test_lpos_words_both_directions(reverse):
    word = 0xABCDE12
    bits = lpos_bits(word) * 3
    x = tape_positions(len(bits), lambda _: 6.0, reverse)
    run = run_head(readback(x, stripe_centres(len(bits), 5.0, bits), noise=0.5), reverse=reverse)
    assert [found.data for found in run.words] == [word, word]
    assert not any(found.erased or found.erased_bits for found in run.words)
    # each record's bit is the bit written in its frame; the first frame to
    # arrive is the locking group and gives no record
    frames = len(bits)
    order = list(range(frames))[::-1] if reverse else list(range(frames))
    seen = [int(record.lpos_bit) for record in run.records]
    assert seen == [bits[frame] for frame in order[1:1 + len(seen)]]
    assert len(seen) == frames - 1
    # a word needs its sync bits unerased, and the framer then skips 35 bits
    word_cycles = [found.cycle for found in run.words]
    record_cycles = [record.cycle for record in run.records]
    first, second = (record_cycles.index(cycle) for cycle in word_cycles)
    assert second - first == 36


def test_lpos_word_flags_erased_data():
    word = 0x5A5A5A5
    bits = lpos_bits(word) * 2
    # the first word has no record of its first sync bit, so only the second
    # is found; its data bit 27 - 12 comes from a frame without A
    missing = {(36 + 20, "A")}
    x = tape_positions(len(bits), lambda _: 6.0, False)
    run = run_head(readback(x, stripe_centres(len(bits), 0.0, bits, missing)))
    assert len(run.words) == 1
    _, data, erased, erased_bits = run.words[0]
    assert erased and erased_bits == 1 << 15
    assert (data ^ word) & ~erased_bits == 0
    bad = [record for record in run.records if record.bad]
    assert len(bad) == 1 and bad[0].lpos_erased
    assert sum(1 for _, kind in run.events if kind == servo.EVT_ERASED) == 1


@pytest.mark.parametrize("name", ["A", "B", "C", "D"])
def test_missing_burst_gives_one_bad_frame(name):
    frames = 16
    x = tape_positions(frames, lambda _: 8.0, False)
    run = run_head(readback(x, stripe_centres(frames, -8.0, missing={(8, name)})))
    bad = [record for record in run.records if record.bad]
    assert len(bad) == 1
    record = bad[0]
    assert not record.pes1_valid and not record.pes2_valid
    assert record.pes1 == 0 and record.pes2 == 0 and record.speed == 0
    assert record.lpos_erased and record.lock
    assert all(abs(other.pes1 / 256.0 + 8.0) < 0.1 for other in run.records if not other.bad)
    assert [record.frame for record in run.records] == list(range(len(run.records)))
    assert not any(kind == servo.EVT_LOSS for _, kind in run.events)


def test_loss_after_bad_frames_and_relock():
    frames = 30
    missing = {(frame, "B") for frame in range(10, 16)}
    x = tape_positions(frames, lambda _: 8.0, False)
    run = run_head(readback(x, stripe_centres(frames, 3.0, missing=missing)),
                   writes=[(servo.FRAME_CFG, servo.RESET[servo.FRAME_CFG] & ~0xF | 3)])
    flags = [(record.bad, record.lock) for record in run.records]
    first_bad = flags.index((True, True))
    assert flags[first_bad:first_bad + 3] == [(True, True), (True, True), (True, False)]
    assert sum(1 for _, kind in run.events if kind == servo.EVT_LOSS) == 1
    # back in LOCK after the bursts return, with good records again
    assert flags[-1] == (False, True)
    assert sum(1 for bad, _ in flags if not bad) >= frames - 16


def test_speed_ramp_moves_d_with_hysteresis():
    # 3.5% faster per frame, within the frame windows' -T/16
    frames = 80
    x = tape_positions(frames, lambda pos: min(12.0, math.exp(0.035 * max(0.0, pos) / 200.0)),
                       False)
    y = 15.0
    run = run_head(readback(x, stripe_centres(frames, y), noise=0.5),
                   writes=[(servo.PITCH_INIT, int(pitch_samples(1.0)))])
    ds = [d for _, _, d, _ in run.trace]
    assert ds[0] == 3 and ds[-1] == 0
    assert sorted(set(ds)) == [0, 1, 2, 3]
    for (_, _, before, _), (_, _, after, pitch) in zip(run.trace, run.trace[1:]):
        whole = int(pitch) >> 7
        assert abs(after - before) <= 1
        if after > before:
            assert (whole >> before) >= 80
        if after < before:
            assert (whole >> before) < 32
    # under acceleration the ratios are ratios of times, so the expected
    # positions come from the true crossing times of the stripes
    stripes = stripe_centres(frames, y)
    times = {(frame, name, index): crossing_samples(x, centre, False)
             for frame, name, index, centre in stripes}
    a1_times = np.array([times[(frame, "A", 1)] for frame in range(frames)])
    good = [record for record in run.records if not record.bad]
    assert len(good) == len(run.records) >= frames - 2
    for record in good:
        frame = int(np.argmin(np.abs(a1_times - record.a1_cycle / 4.0)))
        t = {key[1:]: value for key, value in times.items() if key[0] == frame}
        n1 = sum(t[("B", i)] - t[("A", i)] for i in range(1, 5))
        d1 = sum(2 * (t[("C", i)] - t[("A", i)]) for i in (1, 3))
        n2 = sum(t[("D", i)] - t[("C", i)] for i in range(1, 5))
        d2 = sum(2 * (t[("D", i)] - t[("B", i)]) for i in (1, 3))
        for pes, ratio in ((record.pes1, n1 / d1), (record.pes2, n2 / d2)):
            expected = (ratio * 65536.0 - 32768.0) * -7611.0 / 4096.0 / 256.0
            assert abs(pes / 256.0 - expected) < 0.1


def test_float_demodulator_matches_geometry():
    speed, y = 5.0, -12.0
    frames = 12
    x = tape_positions(frames, lambda _: speed, True)
    samples = readback(x, stripe_centres(frames, y))
    exact = run_head(samples, reverse=True)
    real = run_head(samples, reverse=True, exact=False)
    assert len(real.records) == len(exact.records)
    for fixed, floating in zip(exact.records, real.records):
        assert abs(floating.pos1_um - y) < 0.05
        assert abs(floating.pos2_um - y) < 0.05
        assert abs(fixed.pes1 / 256.0 - floating.pos1_um) < 0.06


def test_record_layout_follows_the_chapter():
    value = servo.record_word(3, 0x1A5, -2, 0x1234, 0xBEEF, True, False, True, False, True, False)
    assert value & 0x3 == 3
    assert (value >> 2) & 0xFF == 0xA5
    assert (value >> 10) & 0xFFFF == 0xFFFE
    assert (value >> 26) & 0xFFFF == 0x1234
    assert (value >> 42) & 0xFFFF == 0xBEEF
    assert [(value >> bit) & 1 for bit in range(58, 64)] == [1, 0, 1, 0, 1, 0]
    assert servo.decode_record(value)["pes1"] == -2


def test_register_resets_follow_the_interface_table():
    assert servo.RESET[servo.PITCH_INIT] == 0x68
    assert servo.RESET[servo.DETECT] == 0x30AC6
    assert servo.RESET[servo.AMP_INIT] == 0x200
    assert servo.RESET[servo.FRAME_CFG] == 0xC04
    assert servo.RESET[servo.PES_K] == 0xE245
    assert servo.RESET[servo.PES_R0] == 0x8000
    assert servo.RESET[servo.SYNC] == 0xE8


def test_disable_stops_the_head_and_enable_restarts_it():
    frames = 20
    x = tape_positions(frames, lambda _: 10.0, False)
    samples = readback(x, stripe_centres(frames, 0.0))
    port = np.zeros(4 * len(samples), dtype=np.int64)
    port[1::4] = samples
    middle = 2 * len(port) // 5
    writes = [(0, 1, servo.CTRL, 1), (middle, 1, servo.CTRL, 0), (middle + 400, 1, servo.CTRL, 1)]
    results, _ = servo.run_model(port, writes)
    first, second = results[1].runs
    assert first.stop == middle and second.start >= middle + 400
    assert all(record.cycle < middle for record in first.records)
    assert second.records[0].frame == 0
    assert len(first.records) + len(second.records) >= frames - 8


@pytest.mark.parametrize("speed,factor,reverse", [(1.0, 0.25, False), (1.0, 4.0, True),
                                                  (12.0, 0.25, True), (12.0, 4.0, False)])
def test_search_acquires_whatever_the_register_says(speed, factor, reverse):
    frames = 8
    x = tape_positions(frames, lambda _: speed, reverse)
    pitch_init = int(round(pitch_samples(speed) * factor))
    run = run_head(readback(x, stripe_centres(frames, 10.0), noise=0.5), reverse=reverse,
                   writes=[(servo.PITCH_INIT, pitch_init)])
    assert any(kind == "LOCK" for _, kind in run.events)
    assert abs(run.pitch / 128.0 - pitch_samples(speed)) < 0.01 * pitch_samples(speed)
    good = [record for record in run.records if not record.bad]
    assert len(good) >= 2
    assert all(abs(record.pes1 / 256.0 - 10.0) < 0.1 for record in good)


def write_folder(folder, port, writes, records, reads):
    with open(folder / "servo_in.txt", "w", encoding="ascii") as handle:
        handle.write("# servo_in 64\n")
        for first in range(0, len(port), 64):
            tokens = [f"{int(value) & 0xFF:02x}" + ("*" if (first + index) % 4 == 0 else "")
                      for index, value in enumerate(port[first:first + 64])]
            handle.write(f"{first} " + " ".join(tokens) + "\n")
    with open(folder / "regs.txt", "w", encoding="ascii") as handle:
        handle.write("# 1 4 21\n")
        for cycle, head, offset, value in writes:
            address = (servo.BLOCK << 14) | (head << 12) | offset
            handle.write(f"{cycle} {address:x} {value:x}\n")
    with open(folder / "servo_out.txt", "w", encoding="ascii") as handle:
        for cycle, value in records:
            handle.write(f"{cycle} {value:016x} 1\n")
    with open(folder / "servo_regs_end.txt", "w", encoding="ascii") as handle:
        handle.write("# servo_regs_end\n")
        for cycle, head, offset, value in reads:
            handle.write(f"{cycle} {head} {offset:03x} {value:08x}\n")


def test_check_servo_passes_model_dumps_and_fails_planted_faults(tmp_path):
    import check_servo

    frames = 14
    x = tape_positions(frames, lambda _: 9.0, False)
    samples = readback(x, stripe_centres(frames, 4.0, missing={(6, "C")}), noise=0.5)
    port = np.zeros(4 * len(samples) + 400, dtype=np.int64)
    port[2:4 * len(samples):4] = samples
    writes = [(2, 2, servo.CTRL, 1)]
    results, registers = servo.run_model(port, writes)
    made = results[2].records
    assert len(made) >= 10 and any(record.bad for record in made)
    stream = [(record.cycle + 60, record.value) for record in made]
    end = len(port) - 40
    offsets = [servo.LAST_LO, servo.LAST_HI, servo.LPOS_WORD, servo.PITCH]
    offsets += [servo.COUNT_BASE + 4 * index for index in range(servo.NUM_COUNTS)]

    def reads(overflow=0):
        rows = []
        for offset in offsets:
            if offset == servo.COUNT_BASE + 4 * servo.EVT_OVERFLOW:
                rows.append((end, 2, offset, overflow))
                continue
            lo_read = (end, rows[0][3]) if offset == servo.LAST_HI else None
            _, values = servo.expected_register(results, registers, 2, offset, end,
                                                lo_read=lo_read)
            rows.append((end, 2, offset, min(values)))
        return rows

    def run(name, records, rows):
        folder = tmp_path / name
        folder.mkdir()
        write_folder(folder, port, writes, records, rows)
        return check_servo.check(str(folder), quiet=True)

    assert run("clean", stream, reads()) == []
    flipped = list(stream)
    flipped[3] = (flipped[3][0], flipped[3][1] ^ (1 << 20))
    assert run("flipped", flipped, reads())
    assert run("lost", stream[:4] + stream[5:], reads())
    assert run("unexplained", stream[:4] + stream[5:], reads(overflow=1))
    # a stall holds records 2 and 3 in the head's two entries when record 4 is made
    stalled = list(stream)
    for index in (2, 3):
        stalled[index] = (made[4].cycle + 100 + index, stream[index][1])
    stalled = stalled[:4] + stalled[5:]
    assert run("dropped", stalled, reads(overflow=1)) == []
    assert run("dropped_uncounted", stalled, reads())
    assert run("counter", stream, reads(overflow=1))
    bad_count = [(c, h, o, v + 1 if o == servo.COUNT_BASE + 4 * servo.EVT_BAD else v)
                 for c, h, o, v in reads()]
    assert run("bad_count", stream, bad_count)
    for name, records, rows in (("no_records", [], reads()), ("no_reads", stream, [])):
        with pytest.raises(check_servo.DumpError):
            run(name, records, rows)
    (tmp_path / "clean" / "servo_in.txt").unlink()
    with pytest.raises(check_servo.DumpError):
        check_servo.check(str(tmp_path / "clean"), quiet=True)


@pytest.mark.parametrize("exact", [True, False])
def test_chunked_run_equals_window_by_window(exact):
    """Across D changes, a loss and a DETECT write in mid-run."""
    frames = 40
    missing = {(frame, "A") for frame in range(24, 30)}
    x = tape_positions(frames, lambda pos: min(12.0, 1.5 * math.exp(0.06 * max(0.0, pos) / 200.0)),
                       False)
    samples = readback(x, stripe_centres(frames, -6.0, missing=missing), noise=1.0)
    port = np.zeros(4 * len(samples), dtype=np.int64)
    port[0::4] = samples
    writes = [(0, 0, servo.PITCH_INIT, int(pitch_samples(1.5))), (0, 0, servo.CTRL, 1),
              (len(port) // 2 + 1, 0, servo.DETECT, servo.RESET[servo.DETECT] + 1)]
    registers = servo.Registers(writes)
    runs = []
    for method in ("run", "run_reference"):
        head = servo.Head(0, registers, 0, False, exact=exact)
        getattr(head, method)(samples, probes=[(len(port) // 3, len(port) // 3 + 2000)])
        runs.append(head)
    fast, reference = runs
    assert len({d for _, _, d, _ in reference.trace}) >= 3
    assert any(kind == servo.EVT_LOSS for _, kind in reference.events)
    assert [(record.value, record.pos1_um) for record in fast.records] == \
        [(record.value, record.pos1_um) for record in reference.records]
    assert fast.stripes == reference.stripes and fast.events == reference.events
    assert fast.trace == reference.trace and fast.amplitudes == reference.amplitudes


def test_realign_restarts_enabled_heads_after_four_cycles():
    registers = servo.Registers([(0, 0, servo.CTRL, 1), (0, 2, servo.CTRL, 3)])
    marks = [0, 1001]
    runs = servo.head_runs(3000, registers, marks)
    assert runs == [servo.Run(0, 0, 1001, 0), servo.Run(0, 1005, 3000, 0),
                    servo.Run(2, 2, 1001, 1), servo.Run(2, 1007, 3000, 1)]


def test_short_disable_restarts_the_head_one_sample_later():
    # head 1 takes cycles 1, 5, 9, ...; a disable in cycles 1002 to 1003
    # falls between its samples of 1001 and 1005
    writes = [(0, 1, servo.CTRL, 1), (1002, 1, servo.CTRL, 0), (1004, 1, servo.CTRL, 1),
              (2002, 1, servo.CTRL, 0), (2010, 1, servo.CTRL, 1)]
    runs = servo.head_runs(3000, servo.Registers(writes))
    assert runs == [servo.Run(1, 1, 1002, 0), servo.Run(1, 1009, 2002, 0),
                    servo.Run(1, 2013, 3000, 0)]


def test_d_change_reaches_the_windows_four_samples_later():
    frames = 6
    x = tape_positions(frames, lambda _: 1.0, False)
    run = run_head(readback(x, stripe_centres(frames, 0.0)), writes=[(servo.PITCH_INIT, 104)])
    changes = [(cycle // 4, d) for cycle, _, d, _ in run.trace]
    first = next((sample, d) for sample, d in changes if d != 1)
    assert run.d_switch >= first[0] + servo.D_LATENCY
    assert first[1] == 2


def test_block_reset_clears_counters_and_last_record():
    frames = 16
    x = tape_positions(frames, lambda _: 10.0, False)
    samples = readback(x, stripe_centres(frames, 2.0))
    port = np.zeros(4 * len(samples), dtype=np.int64)
    port[0::4] = samples
    middle = len(port) // 2
    resets = [(middle, middle + 8)]
    writes = [(0, 0, servo.CTRL, 1), (middle + 20, 0, servo.CTRL, 1)]
    results, registers = servo.run_model(port, writes, resets=resets)
    first, second = results[0].runs
    assert first.stop == middle and second.start >= middle + 20
    assert first.records and second.records
    end = len(port) - 1
    frames_offset = servo.COUNT_BASE + 4 * servo.EVT_FRAME
    _, counts = servo.expected_register(results, registers, 0, frames_offset, end)
    assert counts == {len(second.records)}
    assert servo.expected_register(results, registers, 0, servo.LAST_HI, end) is None
    _, last = servo.expected_register(results, registers, 0, servo.LAST_LO, end)
    assert last == {second.records[-1].value & 0xFFFFFFFF}
    _, last = servo.expected_register(results, registers, 0, servo.LAST_HI, end,
                                      lo_read=(end, min(last)))
    assert last == {second.records[-1].value >> 32}
    _, last = servo.expected_register(results, registers, 0, servo.LAST_LO, middle + 10)
    assert last == {0}
    _, before = servo.expected_register(results, registers, 0, frames_offset, middle - 1)
    assert len(first.records) in before


def test_block_registers_reach_every_head_and_head_registers_one():
    writes = [(10, 1, servo.FRAME_CFG, 0x3F03), (20, 3, servo.PES_K, 0x1234),
              (30, 2, servo.SYNC, 0x5A), (40, 0, servo.IRQ_ENABLE, 0x5)]
    registers = servo.Registers(writes)
    for head in range(servo.HEADS):
        assert registers.at(head, servo.FRAME_CFG, 9) == servo.RESET[servo.FRAME_CFG]
        assert registers.at(head, servo.FRAME_CFG, 10) == 0x3F03
        assert registers.at(head, servo.SYNC, 30) == 0x5A
        assert registers.at(head, servo.PES_K, 50) == (0x1234 if head == 3
                                                       else servo.RESET[servo.PES_K])
        assert registers.at(head, servo.IRQ_ENABLE, 50) == (0x5 if head == 0 else 0)
    scope = {servo.PITCH_INIT, servo.DETECT, servo.AMP_INIT, servo.FRAME_CFG, servo.SYNC,
             servo.LAST_LO, servo.LAST_HI}
    scope |= {servo.COUNT_BASE + 4 * index for index in range(servo.NUM_COUNTS)}
    assert servo.BLOCK_SCOPE == scope


def two_heads(frames=14):
    """Heads 0 and 2 read the same pattern, with B of frame 6 missing for
    head 2 only."""
    x = tape_positions(frames, lambda _: 9.0, False)
    clean = readback(x, stripe_centres(frames, 4.0), noise=0.5)
    missing = readback(x, stripe_centres(frames, 4.0, missing={(6, "B")}), noise=0.5, seed=2)
    port = np.zeros(4 * len(clean), dtype=np.int64)
    port[0::4] = clean
    port[2::4] = missing
    return port


def test_counters_sum_the_events_of_every_head_and_clear_through_any_head():
    port = two_heads()
    writes = [(0, 0, servo.CTRL, 1), (2, 2, servo.CTRL, 1)]
    results, registers = servo.run_model(port, writes)
    end = len(port) - 1
    frames_offset = servo.COUNT_BASE + 4 * servo.EVT_FRAME
    bad_offset = servo.COUNT_BASE + 4 * servo.EVT_BAD
    made = len(results[0].records) + len(results[2].records)
    assert len(results[0].records) >= 10 and len(results[2].records) >= 10
    for head in range(servo.HEADS):
        assert servo.expected_register(results, registers, head, frames_offset, end) == \
            (0xFFFFFFFF, {made})
        assert servo.expected_register(results, registers, head, bad_offset, end)[1] == {1}
    # a clear through head 3 clears the counter for every head, and the
    # status bit of head 2 stays its own
    middle = results[2].records[8].cycle + 300
    cleared = writes + [(middle, 3, frames_offset, 0)]
    results, registers = servo.run_model(port, cleared)
    later = sum(1 for head in (0, 2) for record in results[head].records
                if record.cycle >= middle)
    for head in range(servo.HEADS):
        _, counts = servo.expected_register(results, registers, head, frames_offset, end)
        assert counts == {later}
    bad_bit = 1 << servo.IRQ_BIT[servo.EVT_BAD]
    mask, values = servo.expected_register(results, registers, 2, servo.IRQ_STATUS, end)
    assert {value & mask & bad_bit for value in values} == {bad_bit}
    mask, values = servo.expected_register(results, registers, 0, servo.IRQ_STATUS, end)
    assert {value & mask & bad_bit for value in values} == {0}


def test_last_record_is_the_blocks_and_its_high_half_follows_the_low_read():
    port = two_heads()
    writes = [(0, 0, servo.CTRL, 1), (2, 2, servo.CTRL, 1)]
    results, registers = servo.run_model(port, writes)
    records = sorted((record.cycle, record.value) for head in (0, 2)
                     for record in results[head].records)
    assert {value & 3 for _, value in records} == {0, 2}
    read = records[-3][0] + 1000
    held = [value for cycle, value in records if cycle < read - 256][-1]
    _, low = servo.expected_register(results, registers, 1, servo.LAST_LO, read)
    assert held & 0xFFFFFFFF in low
    _, high = servo.expected_register(results, registers, 3, servo.LAST_HI, len(port) - 1,
                                      lo_read=(read, held & 0xFFFFFFFF))
    assert high == {held >> 32}
    _, before = servo.expected_register(results, registers, 0, servo.LAST_LO, 100)
    assert before == {0}
    _, high = servo.expected_register(results, registers, 0, servo.LAST_HI, 200,
                                      lo_read=(100, 0))
    assert high == {0}


@pytest.mark.parametrize("erased,found", [((), True), ((3,), True), ((3, 5), False),
                                          ((0,), False)])
def test_one_erased_sync_bit_is_allowed(erased, found):
    """A whole frame missing from a sync bit of 0 gives a bad frame, whose
    bit is 0 and erased: one such bit still finds the word, two do not, and
    one in place of a sync bit of 1 makes the sync differ."""
    word = 0x1234567
    bits = lpos_bits(word) * 3
    frames = len(bits)
    missing = {(36 + position, name) for position in erased for name in "ABCD"}
    x = tape_positions(frames, lambda _: 6.0, False)
    run = run_head(readback(x, stripe_centres(frames, 3.0, bits, missing), noise=0.5))
    bad = [record for record in run.records if record.bad]
    assert len(bad) == len(erased)
    words = [found_word.data for found_word in run.words]
    assert words == ([word, word] if found else [word])
