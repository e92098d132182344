#!/usr/bin/env python3
"""Case writer of the servo front testbench, with the chapter's arithmetic of conditioning, pulses, divider and position."""

import argparse
from pathlib import Path

import numpy as np

HEADS = 4
RESET_CYCLES = 5
COND_LATENCY = 6
PULSE_LATENCY = 4
SLOT_RESET = 2
PULSE_MOD = 1 << 22
STRIPE_MOD = 1 << 23
IDLE, R1, R2 = 0, 1, 2
SEARCH, LOCK = 1, 2
RATIO_VISITS = 4
SEARCH_SPAN = 256 << 6


def sat16(value):
    return max(-32768, min(32767, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def init_d(pitch):
    if pitch < 80:
        return 0
    if pitch < 160:
        return 1
    if pitch < 320:
        return 2
    return 3


class Config:
    def __init__(self, rng, scenario):
        self.pitch_init = [int(rng.integers(20, 700)) for _ in range(HEADS)]
        self.thr_frac = [int(rng.integers(0, 16)) for _ in range(HEADS)]
        self.amp_decay = [int(rng.choice([0, 3, 8, 12, 15])) for _ in range(HEADS)]
        self.dc_shift = [int(rng.choice([0, 1, 4, 10, 15])) for _ in range(HEADS)]
        self.thr_min = [int(rng.integers(0, 120)) for _ in range(HEADS)]
        self.amp_init = [int(rng.integers(0, 4096)) for _ in range(HEADS)]
        self.pes_k = [int(rng.integers(-32768, 32768)) for _ in range(HEADS)]
        self.pes_r0 = [int(rng.integers(0, 65536)) for _ in range(HEADS)]
        if scenario == "default":
            self.thr_frac = [6] * HEADS
            self.amp_decay = [12] * HEADS
            self.dc_shift = [10] * HEADS
            self.thr_min = [48] * HEADS
            self.amp_init = [512] * HEADS
            self.pes_k = [-7611] * HEADS
            self.pes_r0 = [0x8000] * HEADS
        if scenario in ("limits", "threshold"):
            # D = 0, no DC loop and a fixed threshold, so that a pulse is the
            # sample that the waveform puts at its peak
            self.pitch_init = [40] * HEADS
            self.thr_frac = [0] * HEADS
            self.dc_shift = [0] * HEADS
            self.thr_min = [100] * HEADS if scenario == "limits" else list(THRESHOLD_MIN)


def make_stimulus(rng, cycles, scenario):
    """Inputs of every cycle, before the frame closes are placed."""
    stim = {
        "rst_n": np.ones(cycles, dtype=np.int64),
        "sample": np.zeros(cycles, dtype=np.int64),
        "frame": np.zeros(cycles, dtype=np.int64),
        "enable": np.zeros((cycles, HEADS), dtype=np.int64),
        "reverse": np.zeros((cycles, HEADS), dtype=np.int64),
        "frm_d": np.zeros((cycles, HEADS), dtype=np.int64),
        "pitch_int": np.zeros((cycles, HEADS), dtype=np.int64),
        "state": np.zeros((cycles, HEADS), dtype=np.int64),
    }
    stim["rst_n"][:RESET_CYCLES] = 0

    # markers every four cycles, with a few moves
    phase = 0
    moves = []
    if scenario not in ("default", "limits", "threshold"):
        moves = sorted(rng.choice(np.arange(cycles // 5, cycles - 200), size=2, replace=False))
    for cycle in range(RESET_CYCLES, cycles):
        if moves and cycle == moves[0]:
            phase = (phase + int(rng.integers(1, 4))) % 4
            moves.pop(0)
        if (cycle - RESET_CYCLES) % 4 == phase:
            stim["frame"][cycle] = 1

    # per head: enable periods, direction, pitch, D
    for head in range(HEADS):
        reverse = int(rng.integers(0, 2))
        stim["reverse"][:, head] = reverse
        cycle = RESET_CYCLES + int(rng.integers(0, 40))
        while cycle < cycles:
            run = int(rng.integers(4000, 20000))
            stim["enable"][cycle : cycle + run, head] = 1
            cycle += run + int(rng.integers(40, 400))
        pitch = int(rng.integers(20, 300))
        stim["pitch_int"][:, head] = pitch
        cycle = 0
        while cycle < cycles:
            span = int(rng.integers(2000, 12000))
            stim["state"][cycle : cycle + span, head] = int(rng.choice([SEARCH, LOCK]))
            cycle += span
        d = int(rng.integers(0, 4))
        cycle = 0
        while cycle < cycles:
            span = int(rng.integers(200, 3000))
            stim["frm_d"][cycle : cycle + span, head] = d
            d = int(rng.integers(0, 4))
            cycle += span
    if scenario in ("limits", "threshold"):
        for head in range(HEADS):
            stim["reverse"][:, head] = head & 1
            stim["enable"][:, head] = 0
            stim["enable"][RESET_CYCLES + 8 * head :, head] = 1
            stim["frm_d"][:, head] = 0
            stim["state"][:, head] = LIMIT_STATE[head] if scenario == "limits" else SEARCH
            stim["pitch_int"][:, head] = LIMIT_PITCH[head]
    if scenario == "short_disable":
        for _ in range(6):
            head = int(rng.integers(0, HEADS))
            start = int(rng.integers(2000, cycles - 100))
            stim["enable"][start : start + int(rng.integers(1, 4)), head] = 0
    return stim


def head_waveforms(rng, samples):
    """Pulse trains of each head in its own samples: stripes of a positive and a negative pulse."""
    waves = []
    for _ in range(HEADS):
        pitch = float(rng.uniform(12, 160))
        width = float(rng.uniform(0.8, 6.0))
        amplitude = float(rng.uniform(30, 120))
        noise = float(rng.uniform(0.0, 4.0))
        offset = float(rng.uniform(-20, 20))
        first = 1.0 if rng.integers(0, 2) else -1.0
        time = np.arange(samples, dtype=float)
        wave = np.full(samples, offset)
        centre = float(rng.uniform(0, pitch))
        count = 0
        while centre < samples + 10 * width:
            if count % 7 != 6:
                half = 0.4 * pitch * float(rng.uniform(0.8, 1.2))
                for sign, place in ((first, centre), (-first, centre + half)):
                    window = np.abs(time - place) < 8 * width
                    wave[window] += sign * amplitude * np.exp(-0.5 * ((time[window] - place) / width) ** 2)
            centre += pitch * (3.0 if count % 7 == 6 else 1.0) * float(rng.uniform(0.95, 1.05))
            count += 1
        wave += rng.normal(0.0, noise, samples) if noise > 0 else 0.0
        waves.append(np.clip(np.round(wave), -128, 127).astype(np.int64))
    return waves


# Pairing limits: heads 0 (forward) and 1 (reverse) in SEARCH, heads 2 and 3
# in LOCK, where a pitch of 101 puts the limit (3 * P_int) << 4 a quarter
# sample short of a whole one
LIMIT_STATE = (SEARCH, SEARCH, LOCK, LOCK)
LIMIT_PITCH = (300, 300, 100, 101)
LIMIT_GAP = 400


def limit_value(head):
    return SEARCH_SPAN if LIMIT_STATE[head] == SEARCH else (3 * LIMIT_PITCH[head]) << 4


def pulse_shape(offset):
    """Neighbours of a peak of 40 whose parabola puts the pulse offset/64 sample off the peak, with D = 0."""
    for before in range(1, 40):
        for after in range(1, 40):
            f = (32 * abs(after - before)) // (80 - before - after)
            if f == abs(offset) and (after > before) == (offset > 0) and (offset != 0 or after == before):
                return before, after
    raise SystemExit(f"case writer: no pulse shape for an offset of {offset}")


def limit_waveforms(samples):
    """Stripes whose two pulses lie the pairing limit apart, 1/64 sample less and 1/64 sample more."""
    waves = []
    for head in range(HEADS):
        wave = np.zeros(samples, dtype=np.int64)
        opener = -1 if head & 1 else 1
        limit = limit_value(head)
        span = (limit + 32) >> 6
        offset = limit - (span << 6)
        centre = 200
        count = 0
        while centre + span + 2 < samples:
            # limit, limit + 1, limit - 1, and a stripe well inside
            closer_offset = offset + (0, 1, -1, 0)[count % 4]
            gap = span if count % 4 != 3 else span - 8
            for sign, place, shift in ((opener, centre, 0), (-opener, centre + gap, closer_offset)):
                before, after = pulse_shape(shift)
                wave[place - 1 : place + 2] = [sign * before, sign * 40, sign * after]
            centre += gap + LIMIT_GAP
            count += 1
        waves.append(wave)
    return waves


# Threshold: a peak of 40 (y = 320) is no pulse at a threshold of 320, and
# one of 41 (y = 328) is one at 327; a plateau of two equal samples is a
# pulse at the first
THRESHOLD_MIN = (320, 320, 327, 327)
THRESHOLD_PATTERNS = (
    ((20, 41, 20), (20, 41, 20), True),
    ((20, 40, 20), (20, 41, 20), False),
    ((20, 41, 20), (20, 40, 20), False),
    ((20, 41, 41, 20), (20, 41, 41, 20), True),
    ((20, 41, 20), (20, 41, 41, 20), True),
)


def threshold_waveforms(samples):
    """Stripes of the threshold patterns, and the number of stripes that each head must find."""
    waves = []
    stripes = []
    for head in range(HEADS):
        wave = np.zeros(samples, dtype=np.int64)
        opener = -1 if head & 1 else 1
        centre = 200
        count = 0
        found = 0
        while centre + 700 < samples:
            first, second, pairs = THRESHOLD_PATTERNS[count % len(THRESHOLD_PATTERNS)]
            for sign, place, shape in ((opener, centre, first), (-opener, centre + 100, second)):
                wave[place - 1 : place - 1 + len(shape)] = [sign * value for value in shape]
            found += pairs
            centre += 400
            count += 1
        waves.append(wave)
        stripes.append(found)
    return waves, stripes


class Cond:
    """Input slots and conditioning, by port cycle."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.slot_prev = SLOT_RESET
        self.hold = 0
        self.low_seen = [0] * HEADS
        self.ring = [dict(run=0, n=0, win=0, acc=0, dwin=0, dreq=0, dseen=0, wrestart=0, c=0, amp=0) for _ in range(4)]

    def port(self, position, sample, frame, enable, frm_d):
        """One port cycle: enable is srv_enable of that cycle, frm_d the one two cycles later."""
        slot_next = (self.slot_prev + 1) % 4
        realign = frame and slot_next != 0
        slot = 0 if frame else slot_next
        force = realign or self.hold != 0
        active = bool(enable[slot]) and not force
        low = self.low_seen[slot]
        if realign:
            self.hold = 3
        elif self.hold:
            self.hold -= 1
        for head in range(HEADS):
            if head == slot:
                self.low_seen[head] = 0
            elif not enable[head]:
                self.low_seen[head] = 1
        self.slot_prev = slot

        cfg = self.cfg
        state = self.ring[position]
        if low and state["run"]:
            active = False
        word = dict(head=slot, active=0, count=0, y_valid=0, y=0, thr=0, d=0, restart=0, amp=None)
        if not active:
            state["run"] = 0
            state["dseen"] = frm_d[slot]
            return word
        first = not state["run"]
        dseen = frm_d[slot]
        if first:
            dreq = init_d(cfg.pitch_init[slot])
        elif dseen != state["dseen"]:
            dreq = dseen
        else:
            dreq = state["dreq"]
        wstart = first or state["win"] == 0
        dwin = dreq if wstart else state["dwin"]
        wrestart = (first or dreq != state["dwin"]) if wstart else state["wrestart"]
        win_used = 0 if wstart else state["win"]
        acc_used = 0 if wstart else state["acc"]
        c_used = 0 if first else state["c"]
        x = signed(sample, 8)
        u = x - (c_used >> 8)
        total = acc_used + u
        wend = win_used == (1 << dwin) - 1
        shift = cfg.dc_shift[slot]
        c_next = c_used if shift == 0 else c_used + (((x << 8) - c_used) >> shift)
        amp = (cfg.amp_init[slot] << 12) if first else state["amp"]
        y = total << (3 - dwin)
        if wend:
            mag = abs(y)
            if (mag << 12) > amp:
                amp = amp + (((mag << 12) - amp) >> 2)
            else:
                amp = amp - (amp >> cfg.amp_decay[slot])
        thr = max(cfg.thr_min[slot], ((amp >> 12) * cfg.thr_frac[slot]) >> 4)
        state.update(
            run=1,
            n=0 if first else (state["n"] + 1) & 0xFFFF,
            win=0 if wend else win_used + 1,
            acc=total,
            dwin=dwin,
            dreq=dreq,
            dseen=dseen,
            wrestart=wrestart,
            c=c_next,
            amp=amp,
        )
        word.update(
            active=1,
            count=state["n"],
            y_valid=int(wend),
            y=y if wend else 0,
            thr=thr,
            d=dwin,
            restart=int(wend and wrestart),
            amp=amp >> 12,
        )
        return word


class Pulse:
    """Extrema, fractions, pulse times and stripes, by cond word."""

    def __init__(self):
        self.hist = [dict(count=0, y1=0, y2=0, thr1=0, n1=0) for _ in range(4)]
        self.wait = [None] * 4
        self.open = [dict(open=0, t1=0) for _ in range(4)]
        self.closing = None

    def word(self, position, word, reverse, pitch_int, state):
        """Returns (request, stripe) for a cond word; the stripe belongs to the pulse of the visit before."""
        hist = self.hist[position]
        request = dict(head=word["head"], active=word["active"], valid=0, num=0, den=0)
        found = None
        if not word["active"]:
            hist["count"] = 0
        elif word["y_valid"]:
            y, y1, y2, thr1 = word["y"], hist["y1"], hist["y2"], hist["thr1"]
            if not word["restart"] and hist["count"] == 2:
                is_max = y1 > thr1 and y1 > y2 and y1 >= y
                is_min = y1 < -thr1 and y1 < y2 and y1 <= y
                if is_max or is_min:
                    p = y2 - y
                    q = y2 - 2 * y1 + y
                    f = (32 * abs(p)) // abs(q)
                    found = dict(n=hist["n1"], d=word["d"], is_max=is_max, neg=(p < 0) != (q < 0), f=f)
                    request.update(valid=1, num=abs(p), den=abs(q))
            if word["restart"] or hist["count"] == 0:
                hist.update(count=1, y1=y, thr1=word["thr"], n1=word["count"])
            else:
                hist.update(count=2, y2=y1, y1=y, thr1=word["thr"], n1=word["count"])

        pending = self.wait[position]
        self.wait[position] = found
        stripe = None
        self.closing = None
        pair = self.open[position]
        if not word["active"]:
            pair["open"] = 0
        elif pending is not None:
            d, f = pending["d"], pending["f"]
            delta = -(f << d) if pending["neg"] else (f << d)
            time = ((pending["n"] << 6) - (((1 << d) - 1) << 5) + delta) % PULSE_MOD
            opener = pending["is_max"] != bool(reverse)
            if opener:
                pair.update(open=1, t1=time)
            else:
                if pair["open"]:
                    interval = (time - pair["t1"]) % PULSE_MOD
                    self.closing = interval
                    limit = (3 * pitch_int) << 4 if state == LOCK else SEARCH_SPAN
                    if interval <= limit:
                        stripe = ((pair["t1"] << 1) + interval) % STRIPE_MOD
                pair["open"] = 0
        return request, stripe


def ratio(num, den):
    return (num << 16) // den


def front_words(cfg, stim, waves, cycles):
    """Cond words, amplitude status, fraction requests and pulse words of every cycle."""
    cond = Cond(cfg)
    words = [None] * cycles
    amp_status = np.zeros((cycles, HEADS), dtype=np.int64)
    amp_now = [0] * HEADS
    amp_changes = {}
    zero_word = dict(head=0, active=0, count=0, y_valid=0, y=0, thr=0, d=0, restart=0, amp=None)
    for cycle in range(min(cycles, RESET_CYCLES + COND_LATENCY - 1)):
        words[cycle] = dict(zero_word)
    head_index = [0] * HEADS
    for port in range(RESET_CYCLES - 1, cycles):
        phantom = port < RESET_CYCLES
        if phantom:
            sample, frame, enable = 0, 0, [0] * HEADS
        else:
            frame = int(stim["frame"][port])
            enable = [int(v) for v in stim["enable"][port]]
        frm_d = [int(v) for v in stim["frm_d"][min(port + 2, cycles - 1)]]
        # the sample the pattern gives the head of this slot
        slot = 0 if frame else (cond.slot_prev + 1) % 4
        if not phantom:
            sample = int(waves[slot][head_index[slot]]) & 0xFF
            head_index[slot] += 1
            stim["sample"][port] = sample
        word = cond.port(port % 4, sample, frame, enable, frm_d)
        if word["amp"] is not None and port + 5 < cycles:
            amp_changes[port + 5] = (word["head"], word["amp"])
        if port + COND_LATENCY < cycles:
            words[port + COND_LATENCY] = word
    for cycle in range(cycles):
        if cycle in amp_changes:
            head, value = amp_changes[cycle]
            amp_now[head] = value
        amp_status[cycle] = amp_now

    pulse = Pulse()
    closings = []
    requests = [dict(head=0, active=0, valid=0, num=0, den=0) for _ in range(cycles)]
    pulses = [dict(head=0, active=0, now=0, valid=0, time=0) for _ in range(cycles)]
    for cycle in range(RESET_CYCLES, cycles):
        word = words[cycle]
        later = min(cycle + 2, cycles - 1)
        head = word["head"]
        request, stripe = pulse.word(
            cycle % 4,
            word,
            stim["reverse"][later][head],
            int(stim["pitch_int"][later][head]),
            int(stim["state"][later][head]),
        )
        if pulse.closing is not None:
            closings.append((cycle + 2, head, pulse.closing))
        if cycle + 1 < cycles:
            requests[cycle + 1] = request
        if cycle + PULSE_LATENCY < cycles:
            pulses[cycle + PULSE_LATENCY] = dict(
                head=head,
                active=word["active"],
                now=(word["count"] - 1) & 0xFFFF if word["active"] else 0,
                valid=int(stripe is not None),
                time=stripe or 0,
            )
    return words, amp_status, requests, pulses, closings


def run_case(rng, cycles, scenario):
    cfg = Config(rng, scenario)
    stim = make_stimulus(rng, cycles, scenario)
    if scenario == "limits":
        waves = limit_waveforms(cycles // 4 + 8)
    elif scenario == "threshold":
        waves, wanted = threshold_waveforms(cycles // 4 + 8)
    else:
        waves = head_waveforms(rng, cycles // 4 + 8)
    words, amp_status, requests, pulses, closings = front_words(cfg, stim, waves, cycles)
    if scenario == "limits":
        # every head must meet its limit exactly, and 1/64 sample off each side
        for head in range(HEADS):
            limit = limit_value(head)
            seen = {interval for _, closing_head, interval in closings if closing_head == head}
            if not {limit - 1, limit, limit + 1} <= seen:
                raise SystemExit(f"case writer: head {head} does not meet its pairing limit {limit}")
    if scenario == "threshold":
        for head in range(HEADS):
            found = sum(1 for p in pulses if p["valid"] and p["head"] == head)
            if found != wanted[head]:
                raise SystemExit(f"case writer: head {head} finds {found} stripes, not {wanted[head]}")
    if scenario == "boundary":
        # pairing limits exactly at the interval of a closing pulse, in LOCK
        for cycle, head, interval in closings:
            if interval % 48 == 0 and interval // 48 < (1 << 13) and rng.random() < 0.7:
                stim["pitch_int"][cycle - 1 : cycle + 2, head] = interval // 48
                stim["state"][cycle - 1 : cycle + 2, head] = LOCK
        words, amp_status, requests, pulses, closings = front_words(cfg, stim, waves, cycles)

    # frame closes in the slots of the position ring
    close = dict(
        valid=np.zeros(cycles, dtype=np.int64),
        head=np.zeros(cycles, dtype=np.int64),
        bad=np.zeros(cycles, dtype=np.int64),
        lock=np.zeros(cycles, dtype=np.int64),
        n1=np.zeros(cycles, dtype=np.int64),
        d1=np.zeros(cycles, dtype=np.int64),
        n2=np.zeros(cycles, dtype=np.int64),
        d2=np.zeros(cycles, dtype=np.int64),
        lpos=np.zeros(cycles, dtype=np.int64),
        erased=np.zeros(cycles, dtype=np.int64),
    )
    next_close = [RESET_CYCLES + 200 + int(rng.integers(0, 400)) for _ in range(HEADS)]
    for cycle in range(RESET_CYCLES + 16, cycles - 200):
        word = words[cycle - 8]
        head = word["head"]
        if not word["active"] or cycle < next_close[head]:
            continue
        close["valid"][cycle] = 1
        close["head"][cycle] = head
        bad = int(rng.random() < 0.2)
        close["bad"][cycle] = bad
        close["lock"][cycle] = int(rng.random() < 0.8)
        for n_key, d_key in (("n1", "d1"), ("n2", "d2")):
            den = int(rng.choice([int(rng.integers(1, 1 << 23)), int(rng.integers(1 << 12, 1 << 20)), 0, (1 << 23) - 1]))
            pick = rng.random()
            if pick < 0.7 and den > 0:
                num = int(rng.integers(0, den))
            elif pick < 0.8:
                num = den
            else:
                num = int(rng.integers(0, 1 << 23))
            close[n_key][cycle] = num
            close[d_key][cycle] = den
        close["lpos"][cycle] = int(rng.integers(0, 2))
        close["erased"][cycle] = int(rng.integers(0, 2))
        next_close[head] = cycle + 4 * int(rng.integers(16, 120))
    if scenario == "short_disable" or scenario == "mixed":
        # a few disables right after a close, whose record must not come
        for cycle in np.nonzero(close["valid"])[0][::9]:
            head = int(close["head"][cycle])
            start = int(cycle) + int(rng.integers(1, 30))
            stim["enable"][start : start + 60, head] = 0
        words, amp_status, requests, pulses, closings = front_words(cfg, stim, waves, cycles)

    # divider and position, by cycle
    div_state = [dict(run=0, visits=0, num=0, den=0, active=0) for _ in range(4)]
    div_out = {}
    pos_state = [dict(st=IDLE, v1=0, v2=0, speed=0, lpos=0, erased=0, bad=0, lock=0, n2=0, d2=0, pes1=0, fcount=0) for _ in range(4)]
    pos_req = {}
    records = [None] * cycles
    ratio_wait = 0
    for cycle in range(RESET_CYCLES, cycles):
        # divider pass entered in this cycle
        request = requests[cycle]
        start = pos_req.get(cycle)
        state = div_state[cycle % 4]
        active = request["active"]
        # a request that follows an inactive visit was made before the restart
        load = active and state["active"] and start is not None
        state["active"] = active
        if load:
            state.update(num=start[0], den=start[1], visits=0)
        run = active and (load or state["run"])
        fgo = active and request["valid"]
        rgo = run and not fgo
        done = rgo and state["visits"] == RATIO_VISITS - 1
        value = ratio(state["num"], state["den"]) if done else 0
        state["run"] = int(run and not done)
        state["visits"] = (state["visits"] + int(rgo)) % RATIO_VISITS
        div_out[cycle + 4] = dict(head=request["head"], active=active, valid=int(done), q=value)

        # position logic of this cycle
        out = div_out.get(cycle - 3, dict(head=0, active=0, valid=0, q=0))
        head = out["head"]
        pstate = pos_state[cycle % 4]
        enable_now = int(stim["enable"][cycle][head])
        push = False
        pes2 = 0
        pes = 0
        if out["valid"]:
            pes = sat16(((out["q"] - cfg.pes_r0[head]) * cfg.pes_k[head]) >> 12)
        if not out["active"]:
            pstate.update(st=IDLE, fcount=0)
        elif close["valid"][cycle]:
            assert close["head"][cycle] == head
            if pstate["st"] != IDLE:
                ratio_wait += 1
            bad = int(close["bad"][cycle])
            n1, d1, n2, d2 = (int(close[key][cycle]) for key in ("n1", "d1", "n2", "d2"))
            v1 = int(not bad and n1 < d1)
            v2 = int(not bad and n2 < d2)
            pstate.update(
                v1=v1,
                v2=v2,
                lpos=int(close["lpos"][cycle]),
                erased=int(close["erased"][cycle]),
                bad=bad,
                lock=int(close["lock"][cycle]),
                speed=0 if bad else min(d1 >> 7, 0xFFFF),
                n2=n2,
                d2=d2,
                pes1=0,
            )
            if v1:
                pstate["st"] = R1
                pos_req[cycle + 1] = (n1, d1)
            elif v2:
                pstate["st"] = R2
                pos_req[cycle + 1] = (n2, d2)
            else:
                pstate["st"] = IDLE
                push = True
        elif out["valid"] and pstate["st"] == R1:
            pstate["pes1"] = pes
            if pstate["v2"]:
                pstate["st"] = R2
                pos_req[cycle + 1] = (pstate["n2"], pstate["d2"])
            else:
                pstate["st"] = IDLE
                push = True
        elif out["valid"] and pstate["st"] == R2:
            pstate["st"] = IDLE
            pes2 = pes
            push = True
        if push:
            record = (
                head
                | (pstate["fcount"] << 2)
                | ((pstate["pes1"] & 0xFFFF) << 10)
                | ((pes2 & 0xFFFF) << 26)
                | (pstate["speed"] << 42)
                | (pstate["v1"] << 58)
                | (pstate["v2"] << 59)
                | (pstate["lpos"] << 60)
                | (pstate["erased"] << 61)
                | (pstate["bad"] << 62)
                | (pstate["lock"] << 63)
            )
            if cycle + 1 < cycles and stim["enable"][cycle + 1][head]:
                records[cycle + 1] = (head, record)
            if enable_now:
                pstate["fcount"] = (pstate["fcount"] + 1) & 0xFF
    if ratio_wait:
        raise SystemExit(f"case writer: {ratio_wait} closes fall on a waiting frame, the spacing is too short")
    return cfg, stim, close, words, amp_status, requests, pulses, records


def write_case(directory, cfg, stim, close, words, amp_status, requests, pulses, records):
    cycles = len(words)
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "config.txt", "w") as out:
        out.write(f"{cycles:x}\n")
        for head in range(HEADS):
            out.write(
                f"{cfg.pitch_init[head]:x} {cfg.thr_frac[head]:x} {cfg.amp_decay[head]:x} {cfg.dc_shift[head]:x} "
                f"{cfg.thr_min[head]:x} {cfg.amp_init[head]:x} {cfg.pes_k[head] & 0xFFFF:x} {cfg.pes_r0[head]:x}\n"
            )
    with open(directory / "stim.txt", "w") as out:
        for cycle in range(cycles):
            enable = sum(int(stim["enable"][cycle][h]) << h for h in range(HEADS))
            reverse = sum(int(stim["reverse"][cycle][h]) << h for h in range(HEADS))
            frm_d = sum(int(stim["frm_d"][cycle][h]) << (2 * h) for h in range(HEADS))
            pitch = sum(int(stim["pitch_int"][cycle][h]) << (13 * h) for h in range(HEADS))
            state = sum(int(stim["state"][cycle][h]) << (2 * h) for h in range(HEADS))
            out.write(
                f"{int(stim['rst_n'][cycle]):x} {int(stim['sample'][cycle]):x} {int(stim['frame'][cycle]):x} "
                f"{enable:x} {reverse:x} {frm_d:x} {pitch:x} {state:x} {int(close['valid'][cycle]):x} {int(close['head'][cycle]):x} "
                f"{int(close['bad'][cycle]):x} {int(close['lock'][cycle]):x} {int(close['n1'][cycle]):x} "
                f"{int(close['d1'][cycle]):x} {int(close['n2'][cycle]):x} {int(close['d2'][cycle]):x} "
                f"{int(close['lpos'][cycle]):x} {int(close['erased'][cycle]):x}\n"
            )
    with open(directory / "expect.txt", "w") as out:
        for cycle in range(cycles):
            w = words[cycle]
            amp = sum(int(amp_status[cycle][h]) << (12 * h) for h in range(HEADS))
            r = requests[cycle]
            p = pulses[cycle]
            rec = records[cycle]
            out.write(
                f"{w['head']:x} {w['active']:x} {w['count']:x} {w['y_valid']:x} {w['y'] & 0xFFF:x} {w['thr']:x} "
                f"{w['d']:x} {w['restart']:x} {amp:x} "
                f"{r['head']:x} {int(r['active']):x} {r['valid']:x} {r['num']:x} {r['den']:x} "
                f"{p['head']:x} {p['active']:x} {p['now']:x} {p['valid']:x} {p['time']:x} "
                f"{int(rec is not None):x} {rec[0] if rec else 0:x} {rec[1] if rec else 0:x}\n"
            )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=80000)
    parser.add_argument("--scenario", default="mixed", choices=["mixed", "default", "short_disable", "boundary", "limits", "threshold"])
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    case = run_case(rng, args.cycles, args.scenario)
    write_case(args.dir, *case)
    words, pulses, records = case[3], case[6], case[7]
    print(
        f"case: {args.cycles} cycles, {sum(w['y_valid'] for w in words)} filtered samples, "
        f"{sum(p['valid'] for p in pulses)} stripes, {sum(r is not None for r in records)} records"
    )


if __name__ == "__main__":
    main()
