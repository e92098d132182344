"""Model of the write formatter, written from its chapter: sector layout,
bit-cell timing, precompensation, write stream buffer, underrun and the TLAST
check on the sector's last payload bit."""
import math

FRAME = 4
ONE = 1 << 21
PRE_WORD = 0b1100
LFSR_SEED = 0x7F


def mark_len(cfg):
    length = cfg & 0x3F
    return 32 if length == 0 or length > 32 else length


def decode(regs):
    return {
        "period": max(regs["wr_period"] & 0xFFFF00, ONE),
        "table": [(regs["wr_cfg"] >> (3 * i)) & 7 for i in range(4)],
        "pre_len": 4 * ((regs["wr_cfg"] >> 16) & 0xFF),
        "post_len": 4 * ((regs["wr_cfg"] >> 24) & 0x3F),
        "sync": regs["sync_pattern"],
        "sync_len": mark_len(regs["sync_cfg"]),
        "resync": regs["resync_pattern"],
        "resync_len": mark_len(regs["resync_cfg"]),
        "m": (regs["resync_cfg"] >> 16) & 0xF,
        "codewords": regs["sector_cfg"] & 0xFFF,
        "train": (regs["sector_cfg"] >> 16) & 0xFFF,
    }


def layout(cfg):
    """Fields of the sector, one entry per bit: a fixed bit, ('payload', row)
    or ('parity', row)."""
    bits = []
    for n in range(cfg["pre_len"]):
        bits.append((PRE_WORD >> (3 - n % 4)) & 1)
    for i in range(cfg["sync_len"] - 1, -1, -1):
        bits.append((cfg["sync"] >> i) & 1)
    lfsr = LFSR_SEED
    for _ in range(cfg["train"]):
        bits.append((lfsr >> 6) & 1)
        lfsr = ((lfsr << 1) & 0x7F) | (((lfsr >> 6) ^ (lfsr >> 5)) & 1)
    for row in range(cfg["codewords"]):
        if cfg["m"] and row > 0 and row % cfg["m"] == 0:
            for i in range(cfg["resync_len"] - 1, -1, -1):
                bits.append((cfg["resync"] >> i) & 1)
        bits.extend([("payload", row)] * 63)
        bits.append(("parity", row))
    first_post = len(bits)
    for n in range(cfg["post_len"]):
        bits.append((PRE_WORD >> (3 - n % 4)) & 1)
    return bits, first_post


def tick_frame(n, period):
    """Frame of tick n, counted from the start frame 0."""
    return math.ceil((n + 1) * period / ONE)


def precomp(x, n, table):
    def at(i):
        if i < 0:
            return 0
        return x[min(i, len(x) - 1)]
    flip = [at(i) ^ at(i - 1) for i in (n - 1, n, n + 1)]
    if not flip[1]:
        return 0
    return table[2 * flip[0] + flip[2]]


class Buffer:
    """Two-byte buffer of one track, kept across sectors."""

    def __init__(self):
        self.bytes = []
        self.lasts = []
        self.used = 0
        self.ended = False

    def start(self):
        if self.used:
            self.bytes.pop(0)
            self.lasts.pop(0)
        self.used = 0
        self.ended = False
        # a TLAST taken in the last sector does not count in this one
        self.lasts = [False] * len(self.lasts)

    def take_bit(self):
        bit = (self.bytes[0] >> self.used) & 1
        self.used += 1
        if self.used == 8:
            self.bytes.pop(0)
            self.lasts.pop(0)
            self.used = 0
        return bit


def run_track(slot, regs, starts, stop, takes, end_cycle):
    """Expected cells, gate changes, ready cycles and underrun cycles of one
    track. starts are the cycles in which a start becomes visible, stop the
    cycle in which WRITE_EN falls (or None), and takes maps a head cycle to
    its (byte, last)."""
    cfg = decode(regs)
    bits, first_post = layout(cfg)
    total = len(bits)
    buffer = Buffer()
    cells, gates, ready, underruns, problems = [], [], set(), [], []
    taken = dict(takes)
    used = set()

    def head_after(cycle):
        head = cycle
        while (head + 1) % FRAME != slot:
            head += 1
        return head

    stop_head = head_after(stop) if stop is not None else None
    for index, visible in enumerate(starts):
        head0 = head_after(visible)
        limit = starts[index + 1] if index + 1 < len(starts) else end_cycle
        buffer.start()
        x = []
        padding = False
        dry = False
        frame = 0
        ticks = 0
        finished = False
        if head0 in taken:
            problems.append(f"byte taken in the start cycle {head0}")
        while True:
            frame += 1
            head = head0 + FRAME * frame
            if head >= limit or head >= end_cycle:
                break
            if stop_head is not None and head >= stop_head:
                gates.append((stop_head + 1, 0))
                finished = True
                break
            if ticks < first_post and len(buffer.bytes) <= 1 and not buffer.ended:
                if stop is None or head < stop:
                    ready.add(head)
            if tick_frame(ticks, cfg["period"]) == frame:
                n = ticks
                ticks += 1
                if n < total:
                    field = bits[n]
                    if isinstance(field, int):
                        bit = field
                    elif field[0] == "payload":
                        if padding or not buffer.bytes:
                            if not padding:
                                underruns.append(head + 1)
                            padding = True
                            dry = True
                            bit = 0
                        else:
                            # the last payload bit must come from the TLAST byte
                            if n + 1 < total and bits[n + 1] == ("parity", cfg["codewords"] - 1) \
                                    and not buffer.lasts[0] and not dry:
                                underruns.append(head + 1)
                            bit = buffer.take_bit()
                    else:
                        row_bits = x[-63:]
                        bit = sum(row_bits) & 1
                        padding = False
                    x.append(bit)
                if 1 <= ticks - 1 <= total:
                    cell = ticks - 2
                    if cell == 0:
                        gates.append((head + 1, 1))
                    cells.append((head + 1, x[cell], precomp(x, cell, cfg["table"])))
                if ticks - 1 == total + 1:
                    gates.append((head + 1, 0))
                    finished = True
                    break
            if head in taken:
                used.add(head)
                data, last = taken[head]
                if head not in ready:
                    problems.append(f"byte taken in cycle {head} without ready")
                buffer.bytes.append(data)
                buffer.lasts.append(bool(last))
                buffer.ended = buffer.ended or last
        if not finished:
            problems.append(f"sector {index} of slot {slot} did not finish by cycle {limit}")
    for head in sorted(set(taken) - used):
        problems.append(f"byte taken in cycle {head} outside a sector")
    return cells, gates, ready, underruns, problems
