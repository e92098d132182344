"""Cycle model of rft_itr with its timing loop, from the timing recovery chapter."""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rftmodel.fixed import field, sfield, wrap  # noqa: E402
from rftmodel.itr import HISTORY as HIST_LEN, TAPS, farrow  # noqa: E402

SLOTS = 4
ONE = 1 << 21
FRAC_MASK = ONE - 1
ACC_HIGH = 8 * ONE - 1
ACC_LOW = -2 * ONE
LATENCY = 8
FREQ_EXT = 8
PMIN = 0x2028F6 << FREQ_EXT
PMAX = 0xA00000 << FREQ_EXT
P_LOW, P_HIGH = -(1 << 20), (1 << 20) - 1
I_LOW, I_HIGH = -(1 << 33), (1 << 33) - 1
S_LOW, S_HIGH = -(1 << 23), (1 << 23) - 1
DRIFT_MAX = (1 << 16) - 1
FLAG_FREEZE = 2
FLAG_SLIP = 4
FLAG_PRE = 8

# register fields
CTRL_ENABLE = 0
CTRL_ADAPT_HOLD = 2
LOOP_EN = 0
KP_ACQ, KI_ACQ, KP_TRK, KI_TRK = 8, 13, 20, 25
SLIP_WIN, SLIP_BOUND = 0, 16


def clamp(value, low, high):
    return max(low, min(high, value))


def loop_terms(z, kp, ki):
    """Proportional term (2^-21 samples) and integral term (2^-29 samples) of an error."""
    lifted = z << 16
    return clamp(lifted >> kp, P_LOW, P_HIGH), clamp(lifted >> ki, I_LOW, I_HIGH)


class Track:
    """Per-track state of the frame algorithm and the loop."""

    def __init__(self):
        self.run = False
        self.hist = [0] * HIST_LEN
        self.hflags = [0] * HIST_LEN
        self.acc = 0
        self.backlog = None
        self.carry = 0
        self.freq = 0
        self.wsum = 0
        self.count = 0
        self.drift = 0
        # commands and errors: lists of (cycle seen, value)
        self.load = False
        self.step = None
        self.errors = []

    def disable(self):
        self.run = False
        self.load = False
        self.step = None


class Unit:
    """rft_itr for one lane. Inputs come from a per-cycle stimulus object."""

    def __init__(self, stim, tracks_per_lane):
        self.stim = stim
        self.tpl = tracks_per_lane
        self.tracks = [Track() for _ in range(SLOTS)]
        self.prev = [None] * SLOTS
        # decision-directed errors are taken from the word with FLAG_PRE on
        self.allow = [True] * SLOTS
        self.out = {}
        self.freq_changes = []
        self.freq_history = [[] for _ in range(SLOTS)]

    def run(self, begin, end):
        """Model the cycles begin..end-1 after a reset; returns outputs by cycle."""
        for cycle in range(begin, end):
            self.step(cycle)
        return self.out, self.freq_changes

    def freq_at(self, slot, cycle):
        """itr_freq_state of a slot in a cycle up to two cycles ahead of the last step."""
        for when, period in reversed(self.freq_history[slot]):
            if when <= cycle:
                return period
        return 0

    def step(self, cycle):
        """One cycle: error words and commands reaching the unit, and the word at its input."""
        stim = self.stim
        tracks = self.tracks
        prev = self.prev
        tv = stim.tdet_valid[cycle]
        tt = int(stim.tdet_track[cycle])
        if tv and tt < self.tpl:
            y = wrap(int(stim.tdet_y[cycle]), 8)
            s = wrap(int(stim.tdet_s[cycle]), 10)
            frz = bool(stim.tdet_flags[cycle] & FLAG_FREEZE)
            acq = (stim.pqual_acq[cycle] >> tt) & 1
            search = (stim.pqual_search[cycle] >> tt) & 1
            marked = bool(stim.tdet_flags[cycle] & FLAG_PRE)
            if prev[tt] is not None and not acq and not search and (self.allow[tt] or marked):
                py, ps, pfrz = prev[tt]
                z = y * ps - py * s
                tracks[tt].errors.append((cycle + 2, (z, frz or pfrz, False)))
            prev[tt] = (y, s, frz)
        for slot in range(self.tpl):
            marked = tv and tt == slot and stim.tdet_flags[cycle] & FLAG_PRE
            busy = ((stim.pqual_acq[cycle] | stim.pqual_search[cycle]) >> slot) & 1
            self.allow[slot] = bool((self.allow[slot] or marked) and not busy)
        for slot in range(self.tpl):
            if not (stim.ctrl[slot, cycle] >> CTRL_ENABLE) & 1:
                prev[slot] = None
        ev = stim.terr_valid[cycle]
        et = int(stim.terr_track[cycle])
        if ev and et < self.tpl and (stim.pqual_acq[cycle] >> et) & 1:
            z = wrap(int(stim.terr[cycle]), 12)
            tracks[et].errors.append((cycle + 2, (z, bool(stim.terr_freeze[cycle]), True)))

        # commands of this cycle, taken by words in this cycle or later
        for slot in range(self.tpl):
            track = tracks[slot]
            if cycle in stim.load_cycles[slot]:
                track.load_cycle = cycle
            if cycle in stim.pstep_cycles[slot]:
                track.step_write = (cycle, stim.pstep_value[cycle])
            elif cycle in stim.step_cycles[slot]:
                code = sfield(stim.step_cycles[slot][cycle], 0, 16)
                track.step_write = (cycle, code << 7)

        # the word at the input
        slot = cycle % SLOTS
        if slot >= self.tpl:
            return
        track = tracks[slot]
        self._commands(track, cycle)
        enabled = (stim.ctrl[slot, cycle] >> CTRL_ENABLE) & 1
        if not enabled:
            track.disable()
            track.errors = [e for e in track.errors if e[0] > cycle]
            return
        if not stim.valid[cycle]:
            return
        result = self._frame(track, slot, cycle)
        track.errors = [e for e in track.errors if e[0] > cycle]
        self.freq_changes.append((cycle + 2, slot, result["period"]))
        self.freq_history[slot].append((cycle + 2, result["period"]))
        self.out[cycle + LATENCY] = result

    def _commands(self, track, cycle):
        """Latch the commands that this word takes: loads and steps seen up to now."""
        if getattr(track, "load_cycle", None) is not None:
            track.load = True
            track.load_cycle = None
        if getattr(track, "step_write", None) is not None:
            track.step = track.step_write[1]
            track.step_write = None

    def _frame(self, track, slot, cycle):
        stim = self.stim
        ctrl = int(stim.ctrl[slot, cycle])
        loop = int(stim.loop[slot, cycle])
        slip_reg = int(stim.slip[slot, cycle])
        period = int(stim.period[slot, cycle]) & 0xFFFFFF
        start = int(stim.start[slot, cycle]) & 0xFFFF
        sample = wrap(int(stim.sample[cycle]), 10)
        flags = int(stim.flags[cycle])
        loop_en = (loop >> LOOP_EN) & 1
        hold = (ctrl >> CTRL_ADAPT_HOLD) & 1
        win = field(slip_reg, SLIP_WIN, 4)
        bound = field(slip_reg, SLIP_BOUND, 12)

        # the error that this word takes, with the gains of its own cycle
        error = None
        candidates = [e for e in track.errors if e[0] <= cycle]
        if candidates:
            z, frozen, acq = candidates[-1][1]
            kp = field(loop, KP_ACQ if acq else KP_TRK, 5)
            ki = field(loop, KI_ACQ if acq else KI_TRK, 5)
            p, i = loop_terms(z, kp, ki)
            error = (frozen, p, i)

        restart = not track.run or track.load
        if restart:
            track.hist = [0] * HIST_LEN
            track.hflags = [0] * HIST_LEN
            track.acc = 4 * ONE + start * 32
            track.backlog = None
            track.carry = 0
        track.run = True
        track.load = False
        adj = track.step if track.step is not None else 0
        track.step = None

        track.hist = track.hist[1:] + [sample]
        track.hflags = track.hflags[1:] + [flags]
        track.carry |= flags

        # loop
        p = 0
        loop_slip = False
        if not loop_en or restart:
            track.freq = period << FREQ_EXT
            track.wsum = track.count = track.drift = 0
            t_frame = period
        else:
            t_frame = track.freq >> FREQ_EXT
            if error is not None and not hold:
                frozen, p_term, i_term = error
                hold_slip = win_slip = False
                if frozen:
                    track.drift = min(track.drift + bound, DRIFT_MAX)
                    hold_slip = track.drift >= 1 << 15
                    if hold_slip:
                        track.drift = 0
                else:
                    track.drift = 0
                    p = p_term
                    track.freq = clamp(track.freq + i_term, PMIN, PMAX)
                if win:
                    track.wsum = clamp(track.wsum + p, S_LOW, S_HIGH)
                    track.count += 1
                    half = t_frame >> 1
                    win_slip = track.wsum >= half or track.wsum <= -half
                    if win_slip or track.count == 1 << win:
                        track.wsum = 0
                        track.count = 0
                loop_slip = hold_slip or win_slip

        # NCO
        a = clamp(track.acc + adj + p, ACC_LOW, ACC_HIGH)
        positions = [a - ONE + k * t_frame for k in range(4)]
        due = sum(1 for k in range(3) if positions[k] < 0)
        assert positions[3] >= 0, "q[3] negative"
        track.acc = positions[due]
        queue = []
        lost = 0
        if track.backlog is not None:
            queue.append(("previous", track.backlog))
        for q in positions[:due]:
            whole = q >> 21
            mu = (q & FRAC_MASK) >> 9
            if whole == -1:
                queue.append(("current", mu))
            elif whole == -2:
                queue.append(("previous", mu))
            else:
                lost += 1
        word = queue[0] if queue else None
        track.backlog = None
        dropped = lost
        for kind, mu in queue[1:]:
            if kind == "current" and track.backlog is None:
                track.backlog = mu
            else:
                dropped += 1
        slip = dropped > 0 or loop_slip
        if slip:
            track.carry |= FLAG_SLIP
        result = {"slot": slot, "slip": slip, "period": t_frame, "word": None}
        if word is not None:
            kind, mu = word
            low = 0 if kind == "previous" else 1
            result["time"] = cycle // SLOTS - 4 + low + mu / 4096
            value = farrow(track.hist[low:low + TAPS], mu)
            word_flags = track.carry
            for tap_flags in track.hflags[low:low + TAPS]:
                word_flags |= tap_flags
            track.carry = 0
            result["word"] = (value, word_flags)
        return result


def expected(stim, tracks_per_lane, begin, end):
    """Output words, slips and loop periods of the cycles begin..end-1 of one epoch."""
    unit = Unit(stim, tracks_per_lane)
    out, freq_changes = unit.run(begin, end)
    # FLAG_PRE from the mark level in the cycle before the word leaves
    for cycle, result in out.items():
        if result["word"] is not None and 0 < cycle <= end:
            if (stim.pre_mark[cycle - 1] >> result["slot"]) & 1:
                value, flags = result["word"]
                result["word"] = (value, flags | FLAG_PRE)
    return out, freq_changes
