"""Post-processor model, written from its chapter: the metric, the event
placement, the kept event of a codeword, the correction, the rule that a
codeword with ERASE or FREEZE on one of its own decisions is never corrected,
and the delay of 68 decisions. It works on each track's whole decision list
at once."""

DELAY = 68
LATENCY = 4
Q_MIN, Q_MAX = -2048, 2047
PAR_OK, PAR_FAIL, PAR_CORRECTED, PAR_NONE = 0, 1, 2, 3
EVT_PARITY_FAIL = 10
EVT_CORRECTED = 11
FLAG_ERASE, FLAG_FREEZE = 0, 1


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Event:
    """One GLB_PPP_EVENT image."""

    def __init__(self, word):
        self.mask = word & 0xFF
        self.sign = (word >> 8) & 0xFF
        self.enable = (word >> 16) & 1
        self.odd = bin(self.mask).count("1") % 2 == 1
        self.span = max((n for n in range(8) if self.mask >> n & 1), default=0)

    @property
    def usable(self):
        return self.enable and self.odd


def energy(event, taps):
    """E = floor(sum over q of ds_q^2 / 64), flips e'_p oldest first."""
    flips = []
    for p in range(8):
        n = 7 - p
        if event.mask >> n & 1:
            flips.append(-2 if event.sign >> n & 1 else 2)
        else:
            flips.append(0)
    total = 0
    for q in range(10):
        ds = 0
        for i, tap in enumerate(taps):
            if 0 <= q - i < 8:
                ds += tap * flips[q - i]
        total += ds * ds
    return total // 64


def targets(word):
    return [to_signed(word >> (8 * i), 8) for i in range(3)]


def correlate(decisions, taps, events, thresh):
    """Returns, per closed codeword (index of its bit 63), the kept event and
    whether it corrects. decisions: list of dicts with bit, y, cw, bitpos,
    parity."""
    count = len(decisions)
    bipolar = [1 if d["bit"] else -1 for d in decisions]

    def bit_at(k):
        return bipolar[k] if k >= 0 else -1

    def w_at(k):
        if k < 0:
            return 0
        shat = bit_at(k) * taps[0] + bit_at(k - 1) * taps[1] + bit_at(k - 2) * taps[2]
        return decisions[k]["y"] - shat

    w = [w_at(k) for k in range(count)]
    q_values = []
    for j in range(count - 2):
        v = taps[0] * w[j] + taps[1] * w[j + 1] + taps[2] * w[j + 2]
        q_values.append(min(Q_MAX, max(Q_MIN, v >> 4)))

    def q_at(k):
        return q_values[k] if k >= 0 else 0

    energies = [energy(e, taps) for e in events]
    closes = {}
    kept = None
    flagged = False
    for j in range(count - 2):
        d = decisions[j]
        best = None
        if d["cw"]:
            for index, event in enumerate(events):
                if not event.usable or d["bitpos"] < event.span:
                    continue
                match = True
                metric = -energies[index]
                for n in range(8):
                    if not event.mask >> n & 1:
                        continue
                    sigma = 1 if event.sign >> n & 1 else -1
                    if bit_at(j - n) != sigma:
                        match = False
                        break
                    metric -= sigma * q_at(j - n)
                if not match:
                    continue
                if best is None or metric > best[0]:
                    best = (metric, index)
            if d["bitpos"] == 0:
                kept = None
                flagged = False
            if d["dec_flags"] >> FLAG_ERASE & 1 or d["dec_flags"] >> FLAG_FREEZE & 1:
                flagged = True
            if best is not None and (kept is None or best[0] > kept[0]):
                kept = (best[0], best[1], d["bitpos"])
            if d["bitpos"] == 63:
                fix = (kept is not None and d["parity"] == PAR_FAIL and kept[0] > -thresh
                       and not flagged)
                closes[j] = (kept, fix)
    return closes, energies


def run(stream, trk_ctrl, target, cfg, event_words, tracks):
    """stream: per cycle a dict of the framing word or None, the slot is the
    cycle mod 4. Returns the expected output per cycle."""
    events = [Event(word) for word in event_words]
    thresh = cfg & 0xFF
    rel_fix = (cfg >> 8) & 0xF
    enable = (cfg >> 16) & 1
    cycles = len(stream) + DELAY * 8 + 16
    expected = [None] * cycles
    if not enable:
        raise ValueError("the model covers the enabled unit")

    for track in range(tracks):
        if not trk_ctrl[track] & 1:
            continue
        arrivals = [c for c, word in enumerate(stream) if c % 4 == track and word and word["dec"]]
        decisions = [stream[c] for c in arrivals]
        taps = targets(target[track])
        closes, _ = correlate(decisions, taps, events, thresh)

        # codeword of each decision, from its bit 63
        owner = {}
        for end in closes:
            for k in range(end - 63, end + 1):
                owner[k] = end

        for k, d in enumerate(decisions):
            if k + DELAY >= len(arrivals) or not d["cw"]:
                continue
            end = owner.get(k)
            if end is None:
                raise ValueError("model stimulus holds an unfinished codeword")
            kept, fix = closes[end]
            bit, rel = d["bit"], d["rel"]
            if fix:
                distance = kept[2] - d["bitpos"]
                if 0 <= distance < 8 and events[kept[1]].mask >> distance & 1:
                    bit ^= 1
                    rel = rel_fix
            last = d["bitpos"] == 63
            tail = decisions[end]
            parity = PAR_NONE
            event = 0
            if last:
                parity = PAR_CORRECTED if fix else tail["parity"]
                if tail["parity"] == PAR_FAIL:
                    event |= 1 << EVT_PARITY_FAIL
                if fix:
                    event |= 1 << EVT_CORRECTED
            out_cycle = arrivals[k + DELAY] + LATENCY
            expected[out_cycle] = dict(bit=bit, rel=rel, flags=d["flags"], bitpos=d["bitpos"],
                                       row=tail["row"], segf=tail["segf"], parity=parity,
                                       event=event)
    return expected
