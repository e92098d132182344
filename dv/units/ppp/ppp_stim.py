"""Scenarios of the post-processor testbench: framing words per cycle, the
registers, and the output that the model expects."""

import argparse
import os
import random

import ppp_model as model

TRACKS = 4
IDLE_CYCLES = 400
SEGF_SYNC = 0b001

# track targets {T2, T1, T0}
TARGETS = [(40, 32, 8), (32, 0, -32), (32, 16, -8), (36, 20, 4)]

# singles, tribits of both sign patterns, an even dibit and a disabled event
EVENTS = [0x1_01_01, 0x1_00_01, 0x1_05_07, 0x1_02_07, 0x1_07_07, 0x1_00_07, 0x1_01_03, 0x0_15_1F]


def target_word(taps):
    return sum((tap & 0xFF) << (8 * i) for i, tap in enumerate(taps))


def ideal(bits, taps, k):
    def a(i):
        return (1 if bits[i] else -1) if i >= 0 else -1
    return a(k) * taps[0] + a(k - 1) * taps[1] + a(k - 2) * taps[2]


def track_decisions(rng, taps, codewords, noise, errors, gap, flagged=None, pre_flags=0,
                    carried=None):
    """Decision list of one sector: preamble bits, codewords with resync-like
    gaps, postamble. Written bits have even parity per codeword, and error
    events are flipped where the decided bits match their signs. flagged maps
    (row, bitpos) to the flags of that codeword bit, and pre_flags goes on
    every tenth preamble decision. Without flagged, about 2% of the codeword
    bits carry a random flag. carried maps a row to the flags that framing
    carries into its bit 0 from the decisions before it, which the word's
    flags show and its decision flags do not."""
    forced = {}
    for (mask, sign), row, end in errors:
        for n in range(8):
            if mask >> n & 1:
                forced[(row, end - n)] = not sign >> n & 1

    written = []
    layout = []
    for _ in range(rng.randint(20, 40)):
        written.append(len(written) % 4 < 2)
        layout.append(None)
    for row in range(codewords):
        if row and gap and row % 2 == 0:
            for _ in range(gap):
                written.append(rng.random() < 0.5)
                layout.append(None)
        payload = [rng.random() < 0.5 for _ in range(63)]
        for bitpos in range(63):
            payload[bitpos] = forced.get((row, bitpos), payload[bitpos])
        parity_bit = sum(payload) % 2 == 1
        if forced.get((row, 63), parity_bit) != parity_bit:
            free = next(b for b in range(63) if (row, b) not in forced)
            payload[free] = not payload[free]
            parity_bit = not parity_bit
        payload.append(parity_bit)
        for bitpos, bit in enumerate(payload):
            written.append(bit)
            layout.append((row, bitpos))
    for _ in range(model.DELAY + 20):
        written.append(rng.random() < 0.5)
        layout.append(None)

    decided = list(written)
    for k, lay in enumerate(layout):
        if lay in forced:
            decided[k] = not written[k]

    decisions = []
    parity = 0
    for k, bit in enumerate(decided):
        y = ideal(written, taps, k) + round(rng.gauss(0, noise))
        y = max(-128, min(127, y))
        lay = layout[k]
        word = dict(dec=1, bit=int(bit), y=y, rel=rng.randint(3, 15), flags=0, cw=0, bitpos=0,
                    row=0, segf=0, parity=0)
        if rng.random() < 0.02:
            word["flags"] = rng.choice([1, 2, 4, 8])
        if lay is not None:
            row, bitpos = lay
            parity = (0 if bitpos == 0 else parity) ^ int(bit)
            word.update(cw=1, bitpos=bitpos, row=row, segf=SEGF_SYNC, parity=model.PAR_NONE)
            if bitpos == 63:
                word["parity"] = model.PAR_FAIL if parity else model.PAR_OK
            if flagged is not None:
                word["flags"] = flagged.get(lay, 0)
        else:
            word["flags"] = pre_flags if k % 10 == 0 and k < 20 else 0
        word["dec_flags"] = word["flags"]
        if lay is not None and lay[1] == 0 and carried:
            word["flags"] |= carried.get(lay[0], 0)
        decisions.append(word)
    return decisions


def interleave(rng, per_track, rate):
    """Places each track's decisions in its own slots, a slot carrying a
    decision with probability `rate`."""
    cursor = [0] * TRACKS
    stream = [None] * IDLE_CYCLES
    while any(cursor[t] < len(per_track[t]) for t in range(TRACKS)):
        track = len(stream) % 4
        if cursor[track] < len(per_track[track]) and rng.random() < rate:
            stream.append(per_track[track][cursor[track]])
            cursor[track] += 1
        else:
            stream.append(None)
    return stream


def write(folder, name, stream, expected, trk_ctrl, target, cfg):
    with open(os.path.join(folder, "meta.txt"), "w") as out:
        out.write("%s %d %d\n" % (name, TRACKS, len(expected)))
    with open(os.path.join(folder, "regs.txt"), "w") as out:
        for word in trk_ctrl + target + [cfg] + EVENTS:
            out.write("%08x\n" % word)
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        for cycle in range(len(expected)):
            word = stream[cycle] if cycle < len(stream) else None
            if word is None:
                out.write("0 0 0 00 0 0 0 00 000 0 0\n")
            else:
                out.write("%x %x %x %02x %x %x %x %02x %03x %x %x\n" % (
                    word["dec"], word["cw"], word["bit"], word["y"] & 0xFF, word["rel"],
                    word["flags"], word["dec_flags"], word["bitpos"], word["row"], word["segf"],
                    word["parity"]))
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        for word in expected:
            if word is None:
                out.write("0 0 0 0 00 000 0 0 0000\n")
            else:
                out.write("1 %x %x %x %02x %03x %x %x %04x\n" % (
                    word["bit"], word["rel"], word["flags"], word["bitpos"], word["row"],
                    word["segf"], word["parity"], word["event"]))


def scenario(name, seed):
    rng = random.Random(seed)
    cfg = (1 << 16) | (9 << 8) | 0
    trk_ctrl = [1, 1, 1, 1]
    per_track = []
    if name == "tribit":
        # Track 0 has g = (1, 0.8, 0.2). Row 1 holds a +-+ tribit error and
        # row 3 a +++ one, each must be corrected with its own energy.
        taps = [model.targets(target_word(t)) for t in TARGETS]
        tribit_alt = model.Event(EVENTS[2])
        tribit_same = model.Event(EVENTS[4])
        if model.energy(tribit_alt, taps[0]) != 160 or model.energy(tribit_same, taps[0]) != 928:
            raise SystemExit("tribit energies differ from the chapter's example (160, 928)")
        errors = [[((0x07, 0x05), 1, 30), ((0x07, 0x07), 3, 40)],
                  [((0x01, 0x01), 0, 63), ((0x01, 0x00), 2, 0)],
                  [((0x07, 0x02), 1, 2)],
                  []]
        for track in range(TRACKS):
            per_track.append(track_decisions(rng, taps[track], 5, 2, errors[track], 0, {}))
        rate = 1.0
    elif name == "erase":
        # Every row of tracks 0 to 2 holds a tribit or single error that the
        # correlator would correct. Track 0 carries ERASE on one bit of rows 1
        # and 3 (far from the error and on the parity bit), track 1 FREEZE on
        # rows 0 and 4 (on a flipped bit and on bit 0), and track 2 both on
        # row 2. Those rows must leave as PAR_FAIL. Track 3 has flags on
        # preamble decisions only, SLIP and PRE on codeword bits, and ERASE
        # and FREEZE carried into bit 0 of rows 3 and 4 from the decisions
        # before them, none of which may stop its corrections.
        taps = [model.targets(target_word(t)) for t in TARGETS]
        kinds = [(0x07, 0x05), (0x01, 0x01), (0x07, 0x02), (0x01, 0x00), (0x07, 0x07)]
        errors = [[(kinds[(row + track) % 5], row, 20 + 7 * row) for row in range(5)]
                  for track in range(TRACKS)]
        flagged = [{(1, 50): 1, (3, 63): 1},
                   {(0, 20): 2, (4, 0): 2},
                   {(2, 5): 3},
                   {(1, 30): 4, (2, 10): 8}]
        for track in range(TRACKS):
            per_track.append(track_decisions(rng, taps[track], 5, 2, errors[track], 0,
                                             flagged[track], pre_flags=3 if track == 3 else 0,
                                             carried={3: 1, 4: 2} if track == 3 else None))
        rate = 1.0
    else:
        cfg = (1 << 16) | (rng.randint(0, 15) << 8) | rng.randint(0, 60)
        trk_ctrl = [1, 1, 1, 0]
        for track in range(TRACKS):
            taps = model.targets(target_word(TARGETS[track]))
            errors = []
            for row in range(6):
                if rng.random() < 0.6:
                    kind = rng.choice([(0x01, 0x01), (0x01, 0x00), (0x07, 0x05), (0x07, 0x02),
                                       (0x07, 0x07), (0x07, 0x00)])
                    errors.append((kind, row, rng.randint(2, 63)))
            per_track.append(track_decisions(rng, taps, 6, 9, errors, rng.choice([0, 16])))
        rate = 0.8
    target = [target_word(t) for t in TARGETS]
    stream = interleave(rng, per_track, rate)
    expected = model.run(stream, trk_ctrl, target, cfg, EVENTS, TRACKS)
    corrected = sum(1 for w in expected if w and w["event"] >> model.EVT_CORRECTED & 1)
    if name == "tribit" and corrected < 5:
        raise SystemExit("the model corrected %d of the five planted errors" % corrected)
    if name == "erase":
        # the rule itself, apart from the model: the flagged rows fail, the
        # others are corrected
        fails = {}
        for cycle, word in enumerate(expected):
            if word and word["bitpos"] == 63:
                fails[(cycle % 4, word["row"])] = word["parity"]
        flagged_rows = {(0, 1), (0, 3), (1, 0), (1, 4), (2, 2)}
        for key, parity in sorted(fails.items()):
            want = model.PAR_FAIL if key in flagged_rows else model.PAR_CORRECTED
            if parity != want:
                raise SystemExit("erase scenario: track %d row %d leaves with parity %d, "
                                 "the rule gives %d" % (key[0], key[1], parity, want))
        if len(fails) != 20:
            raise SystemExit("erase scenario: %d codewords close, expected 20" % len(fails))
    return stream, expected, trk_ctrl, target, cfg, corrected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", default="tribit")
    args = parser.parse_args()
    stream, expected, trk_ctrl, target, cfg, corrected = scenario(args.scenario, args.seed)
    write(args.dir, args.scenario, stream, expected, trk_ctrl, target, cfg)
    print("%s: %d cycles, %d codeword bits, %d corrected codewords" % (
        args.scenario, len(expected), sum(1 for w in expected if w), corrected))


if __name__ == "__main__":
    main()
