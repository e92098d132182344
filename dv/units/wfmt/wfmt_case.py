"""Case folders of the write formatter testbench: register values, start
cycles and the byte stream of every track."""
import math
import random
from pathlib import Path

from wfmt_model import decode, layout, tick_frame

TRACKS = 4


def random_regs(rng, rate_low=20.0, rate_high=80.0):
    rate = rng.uniform(rate_low, rate_high)
    period = int(round(83.333333 / rate * (1 << 21)))
    codewords = rng.randint(1, 6)
    return {
        "wr_period": period,
        "wr_cfg": (rng.randint(0, 12) << 24) | (rng.randint(0, 16) << 16) | rng.getrandbits(12),
        "sync_pattern": rng.getrandbits(32),
        "sync_cfg": rng.choice([0, 8, 16, 24, 32, 40]) | (rng.randint(0, 3) << 8),
        "resync_pattern": rng.getrandbits(32),
        "resync_cfg": rng.choice([0, 12, 16, 32]) | (rng.randint(0, 3) << 16),
        "sector_cfg": codewords | (rng.choice([0, 0, 5, 40]) << 16),
    }


def sector_span(regs):
    """Frames from a start to the end of its sector."""
    cfg = decode(regs)
    bits, _ = layout(cfg)
    return tick_frame(len(bits) + 1, cfg["period"])


def payload_bytes(regs):
    return math.ceil(63 * decode(regs)["codewords"] / 8)


def write_case(folder, rng, regs, starts, stops, streams):
    """streams[t] is a list of (byte, last, earliest cycle)."""
    folder = Path(folder)
    end = 0
    for t in range(TRACKS):
        for start in starts[t]:
            end = max(end, start + 4 * sector_span(regs[t]) + 64)
    lines = [f"{end}"]
    for t in range(TRACKS):
        r = regs[t]
        arm = starts[t][1] if len(starts[t]) > 1 else -1
        stop = stops[t] if stops[t] is not None else -1
        lines.append(f"{t} {r['wr_period']:x} {r['wr_cfg']:x} {r['sync_pattern']:x} {r['sync_cfg']:x} "
                     f"{r['resync_pattern']:x} {r['resync_cfg']:x} {r['sector_cfg']:x} "
                     f"{starts[t][0]} {arm} {stop}")
        (folder / f"bytes_{t}.txt").write_text(
            "".join(f"{data:02x} {int(last)} {time}\n" for data, last, time in streams[t]))
    (folder / "config.txt").write_text("\n".join(lines) + "\n")


def two_sectors(rng, regs, first, gap=40):
    """Start cycles of a sector at WRITE_EN and of a second one by SECTOR_ARM."""
    second = first + 4 * sector_span(regs) + gap
    return [first, second]


def steady_stream(rng, count, first, spacing=(0, 40), short_last=None):
    stream = []
    time = first
    for i in range(count):
        time += rng.randint(*spacing)
        last = (i == count - 1) if short_last is None else (i == short_last)
        stream.append((rng.getrandbits(8), last, time))
    return stream
