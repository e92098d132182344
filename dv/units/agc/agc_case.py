#!/usr/bin/env python3
"""Case writer of the gain unit testbench, with a model of the gain chapter.

The stimulus is closed-loop: a small AFE and channel stand-in turns the
model's VGA code and fine gain into the error words of the next frames, so
the loop really acquires, steps the VGA code and searches.
"""

import argparse
from pathlib import Path

import numpy as np

SLOTS = 4
G_MAX = (1 << 18) - 1
SETTLE = 96
SETTLE_ACQ = 4
STEP_UP = 5 << 15
STEP_DOWN = 5 << 13
VGA_STEP = 16
FLAG_FREEZE = 2
FLAG_PRE = 8
EVT_SAT = 1
PRE_AMP = 96
TARGET = 32
RESET_CYCLES = 8
REQUIRED = ("load", "acquisition update", "tracking update", "step up", "correction up",
            "search down", "search up", "weak error dropped", "tone word dropped")
COUNTED = ("load", "acquisition update", "tracking update", "clamp", "step up", "step down",
           "correction up", "correction down", "search down", "search up", "weak error dropped",
           "tone word dropped")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class Track:
    """Loop state of one track as the chapter defines it."""

    def __init__(self):
        self.g = 0
        self.v = 0
        self.hold = 0
        self.dir = 0
        self.short = 0
        self.dwell = 0
        self.allow = True
        self.clip = 0
        self.dd = None
        self.da = None
        self.load = None
        # bus record
        self.sent = 0
        self.fresh = True
        self.enabled_before = False


class Model:
    def __init__(self):
        self.tracks = [Track() for _ in range(SLOTS)]
        self.seen = dict.fromkeys(COUNTED, 0)

    def slot(self, k, line, ahead):
        """Outputs of the slot of track k and the state update, in chapter order.
        ahead is the line of the cycle before, in which the fine gain is chosen,
        or None when that cycle was in reset."""
        tr = self.tracks[k]
        ctrl, cfg, loop = line["ctrl"][k], line["cfg"][k], line["loop"][k]
        enable, hold_hw = ctrl & 1, (ctrl >> 2) & 1
        loop_on = enable and (loop & 1)
        fine = 0
        if ahead is not None:
            ahead_on = (ahead["ctrl"][k] & 1) and (ahead["loop"][k] & 1)
            fine = (tr.g >> 8) if ahead_on else field(ahead["cfg"][k], 0, 10)
        vga = tr.v if loop_on else field(cfg, 16, 8)

        # fine gain of the word
        sample = signed(line["fe_sample"], 10)
        scaled = (sample * fine + 128) >> 8
        scaled = max(-512, min(511, scaled))
        out = (line["fe_valid"], k, scaled & 0x3FF if line["fe_valid"] else 0, line["fe_flags"])

        # AFE bus
        codes = (vga << 8) | line["fe_ofs"]
        send = tr.fresh or (enable and not tr.enabled_before) or codes != tr.sent
        if send:
            tr.sent = codes
        tr.fresh = False
        tr.enabled_before = bool(enable)
        bus = (int(send), k, vga, line["fe_ofs"])

        if not loop_on:
            tr.g = field(cfg, 0, 10) << 8
            tr.v = field(cfg, 16, 8)
            tr.hold = tr.dir = tr.dwell = tr.clip = tr.short = 0
        else:
            self.loop_slot(tr, k, line, loop, hold_hw)
        tr.dd = tr.da = tr.load = None
        return out, bus

    def loop_slot(self, tr, k, line, loop, hold_hw):
        search = (line["search"] >> k) & 1
        acq = (line["acq"] >> k) & 1
        acq_shift, trk_shift = field(loop, 8, 4), field(loop, 12, 4)
        lat, step, dwell_cfg = field(loop, 16, 4), field(loop, 20, 4), field(loop, 24, 8)
        search_en = (loop >> 1) & 1

        # 1. zero-gain start or one loop update
        busy = tr.hold > 0
        if tr.load is not None:
            tr.g = tr.load << 8
            self.seen["load"] += 1
        elif not busy and not hold_hw and not search:
            error, shift = None, 0
            if acq and tr.da is not None:
                error, shift = tr.da, acq_shift
                self.seen["acquisition update"] += 1
            elif not acq and tr.dd is not None:
                error, shift = tr.dd, trk_shift
                self.seen["tracking update"] += 1
            if error is not None:
                value = tr.g - ((error << 16) >> shift)
                self.seen["clamp"] += int(value < 0 or value > G_MAX)
                tr.g = max(0, min(G_MAX, value))

        # 2. correction owed to an earlier step
        tr.hold = tr.hold - 1 if busy else 0
        if tr.dir and tr.hold == (SETTLE_ACQ if tr.short else SETTLE):
            self.seen["correction up" if tr.dir == 1 else "correction down"] += 1
            tr.g = tr.g >> 1 if tr.dir == 1 else min(tr.g << 1, G_MAX)
            tr.dir = 0

        # 3. window
        settle = SETTLE_ACQ if acq else SETTLE
        if not busy and not hold_hw and not search:
            if tr.g >= STEP_UP and tr.v <= 239:
                tr.v += VGA_STEP
                self.seen["step up"] += 1
                tr.dir = 1
                tr.hold = max(lat, 1) + settle
                tr.short = acq
            elif tr.g < STEP_DOWN and tr.v >= 16:
                tr.v -= VGA_STEP
                self.seen["step down"] += 1
                tr.dir = 2
                tr.hold = max(lat, 1) + settle
                tr.short = acq

        # 4. search
        if search and search_en:
            tr.clip = int(tr.clip or (line["sat"] and tr.dwell >= lat))
            tr.dwell = (tr.dwell + 1) % 256
            if tr.dwell == dwell_cfg:
                if tr.clip:
                    tr.v = max(tr.v - step, 0)
                    self.seen["search down"] += 1
                elif (line["dropout"] >> k) & 1:
                    tr.v = min(tr.v + step, 255)
                    self.seen["search up"] += 1
                tr.dwell = 0
                tr.clip = 0
        else:
            tr.dwell = 0
            tr.clip = 0

    def arrivals(self, line):
        if line["tdet_valid"]:
            k = line["tdet_track"]
            s = signed(line["tdet_s"], 10)
            err_min = field(line["loop"][k], 6, 2) * 16 if k < SLOTS else 0
            if k < SLOTS and s != 0 and abs(s) < err_min:
                self.seen["weak error dropped"] += 1
            marked = bool(line["tdet_flags"] & FLAG_PRE)
            usable = k < SLOTS and s != 0 and abs(s) >= err_min and not line["tdet_flags"] & FLAG_FREEZE
            if usable and not (self.tracks[k].allow or marked):
                self.seen["tone word dropped"] += 1
            elif usable:
                diff = signed(line["tdet_y"], 8) - s
                self.tracks[k].dd = diff if s > 0 else -diff
            if k < SLOTS and marked:
                self.tracks[k].allow = True
        for k in range(SLOTS):
            if ((line["search"] | line["acq"]) >> k) & 1:
                self.tracks[k].allow = False
        if line["gerr_valid"]:
            self.tracks[line["gerr_track"]].da = signed(line["gerr"], 11)
        for k in range(SLOTS):
            if (line["load"] >> k) & 1:
                self.tracks[k].load = line["gain"][k]

    def state_word(self, k):
        tr = self.tracks[k]
        return (tr.v << 16) | (tr.g >> 8)


class Channel:
    """AFE and head of one track: the signal level follows the VGA code that
    the AFE applied, LAT frames after the loop changed it."""

    def __init__(self, level, latency):
        self.level = level
        self.latency = latency
        self.codes = [128]

    def frame(self, vga):
        self.codes.append(vga)

    def adc_level(self):
        applied = self.codes[max(0, len(self.codes) - 1 - self.latency)]
        return self.level * 2.0 ** ((applied - 128) / 16.0)


def loop_word(rng, latency):
    word = 1 | (1 << 1)
    word |= int(rng.integers(0, 4)) << 4
    word |= int(rng.integers(0, 4)) << 6
    word |= int(rng.integers(3, 7)) << 8
    word |= int(rng.integers(5, 9)) << 12
    word |= latency << 16
    word |= int(rng.integers(1, 16)) << 20
    word |= int(rng.choice([0, 12, 20, 33])) << 24
    return word


def build(seed, frames):
    rng = np.random.default_rng(seed)
    model = Model()
    latency = [int(rng.integers(0, 7)) for _ in range(SLOTS)]
    loops = [loop_word(rng, latency[t]) for t in range(SLOTS)]
    cfgs = [int(rng.integers(160, 400)) | (int(rng.integers(8, 248)) << 16) for _ in range(SLOTS)]
    channels = [Channel(float(rng.uniform(20, 300)), latency[t]) for t in range(SLOTS)]
    # track 0 starts far too weak and track 3 far too strong for the search
    cfgs[0] = (cfgs[0] & 0x3FF) | (8 << 16)
    cfgs[3] = (cfgs[3] & 0x3FF) | (248 << 16)
    enable_at = [int(rng.integers(2, 30)) for _ in range(SLOTS)]
    loop_at = [int(rng.integers(40, 120)) for _ in range(SLOTS)]
    acq_at = [int(rng.integers(500, 800)) for _ in range(SLOTS)]
    lock_at = [acq_at[t] + int(rng.integers(150, 300)) for t in range(SLOTS)]
    off_at = int(rng.integers(frames // 2, frames // 2 + 200))
    ofs = [0] * SLOTS
    marked = [False] * SLOTS
    stim, expect = [], []

    def enabled(t, frame):
        return int(enable_at[t] <= frame and not (t == 1 and off_at <= frame < off_at + 30))

    def out_level(t):
        return channels[t].adc_level() * model.tracks[t].g / 65536.0

    for cycle in range(frames * SLOTS):
        frame, k = divmod(cycle, SLOTS)
        reset = cycle < RESET_CYCLES
        hold_hw = int(frame % 700 > 640)
        ctrl = [enabled(t, frame) | (hold_hw << 2) for t in range(SLOTS)]
        loop = [loops[t] if frame >= loop_at[t] else loops[t] & ~1 for t in range(SLOTS)]
        search = sum(1 << t for t in range(SLOTS) if loop_at[t] <= frame < acq_at[t])
        acq = sum(1 << t for t in range(SLOTS) if acq_at[t] <= frame < lock_at[t])
        # level steps on the channel force VGA steps while tracking
        if frame == frames // 3:
            channels[k].level *= 0.3
        if frame == 2 * frames // 3:
            channels[k].level *= 5.0
        if rng.random() < 0.02:
            ofs[k] = (ofs[k] + int(rng.integers(-1, 2))) & 0xFF
        dropout = sum(1 << t for t in range(SLOTS) if channels[t].adc_level() < 8)
        valid = int(rng.random() < 0.8 and enabled(k, frame) and not reset)
        line = {
            "fe_valid": valid,
            "fe_sample": int(rng.integers(-512, 512)) & 0x3FF if valid else 0,
            "fe_flags": int(rng.integers(0, 16)) if valid else 0,
            "fe_ofs": ofs[k],
            "sat": int(channels[k].adc_level() > 127 and rng.random() < 0.5),
            "dropout": dropout,
            "ctrl": ctrl,
            "cfg": cfgs,
            "loop": loop,
            "search": search,
            "acq": acq,
            "load": 0,
            "gain": [int(rng.integers(0, 1024)) for _ in range(SLOTS)],
            "tdet_valid": 0,
            "tdet_track": 0,
            "tdet_y": 0,
            "tdet_s": 0,
            "tdet_flags": 0,
            "gerr_valid": 0,
            "gerr_track": 0,
            "gerr": 0,
        }

        # error words of a track arrive two cycles after its slot
        source = (k + 2) % SLOTS
        level = out_level(source)
        if frame == acq_at[source]:
            adc = max(1.0, channels[source].adc_level())
            line["load"] = 1 << source
            line["gain"][source] = int(min(1023, max(1, round(256 * PRE_AMP / adc))))
        elif (acq >> source) & 1 and rng.random() < 0.9:
            line["gerr_valid"] = 1
            line["gerr_track"] = source
            err = round(level - PRE_AMP + rng.normal(0, 3))
            line["gerr"] = max(-1024, min(1023, err)) & 0x7FF
        elif frame >= lock_at[source] and rng.random() < 0.9:
            sign = 1 if rng.random() < 0.5 else -1
            # weak ideal values next to the main one, so that ERR_MIN drops some
            size = int(rng.choice([TARGET, TARGET, 6, 16, 31, 47, 48]))
            ideal = 0 if rng.random() < 0.05 else sign * size
            y = round(sign * size * level / PRE_AMP + rng.normal(0, 2))
            line["tdet_valid"] = 1
            line["tdet_track"] = source
            line["tdet_y"] = max(-128, min(127, y)) & 0xFF
            line["tdet_s"] = ideal & 0x3FF
            line["tdet_flags"] = FLAG_FREEZE if rng.random() < 0.05 else 0
            # the words of the tone before the mark are not used
            if not marked[source] and frame >= lock_at[source] + 20:
                line["tdet_flags"] |= FLAG_PRE
                marked[source] = True
        if reset:
            for key in ("tdet_valid", "gerr_valid", "load", "search", "acq", "sat"):
                line[key] = 0
            line["ctrl"] = [0] * SLOTS
        stim.append(line)

        if reset:
            expect.append((0, (0, 0, 0, 0), (0, 0, 0, 0), [0] * SLOTS))
            continue
        ahead = stim[-2] if len(stim) >= 2 and cycle - 1 >= RESET_CYCLES else None
        out, bus = model.slot(k, line, ahead)
        model.arrivals(line)
        channels[k].frame(model.tracks[k].v)
        expect.append((1, out, bus, [model.state_word(t) for t in range(SLOTS)]))
    return stim, expect, model.seen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=3000)
    args = parser.parse_args()
    stim, expect, seen = build(args.seed, args.frames)
    folder = Path(args.dir)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "config.txt").write_text(f"{len(stim):x}\n")
    with open(folder / "stim.txt", "w") as handle:
        for cycle, line in enumerate(stim):
            words = [int(cycle < RESET_CYCLES), line["fe_valid"], cycle % SLOTS, line["fe_sample"],
                     line["fe_flags"], line["fe_ofs"], line["sat"], line["dropout"]]
            words += line["ctrl"] + line["cfg"] + line["loop"]
            words += [line["tdet_valid"], line["tdet_track"], line["tdet_y"], line["tdet_s"],
                      line["tdet_flags"], line["search"], line["acq"], line["load"]]
            words += line["gain"] + [line["gerr_valid"], line["gerr_track"], line["gerr"]]
            handle.write(" ".join(f"{w:x}" for w in words) + "\n")
    # The check in cycle c sees the word registers written at the end of
    # cycle c - 1 and the loop state written at the end of cycle c - 2.
    with open(folder / "expect.txt", "w") as handle:
        handle.write(" ".join(["0"] * 13) + "\n")
        for cycle in range(len(expect) - 1):
            check, out, bus, _state = expect[cycle]
            state = expect[cycle - 1][3] if cycle > 0 else [0] * SLOTS
            check = check if cycle > 0 and expect[cycle - 1][0] else 0
            words = [check, *out, *bus, *state]
            handle.write(" ".join(f"{w:x}" for w in words) + "\n")
    summary = ", ".join(f"{name} {count}" for name, count in seen.items())
    (folder / "summary.txt").write_text(summary + "\n")
    print(summary)
    missing = [name for name in REQUIRED if seen[name] == 0]
    if missing:
        raise SystemExit(f"the case does not reach: {', '.join(missing)}")


if __name__ == "__main__":
    main()
