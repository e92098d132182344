"""Timing recovery, preamble qualifier, equalizer and tentative detector of
one lane, run cycle by cycle because the loops close through each other."""

from bisect import bisect_right
from dataclasses import dataclass, field as dataclass_field

from . import regmap
from .agc import LATENCY as AGC_LATENCY, STATE_DELAY as GAIN_STATE_DELAY, ERR_MIN, LOOP_EN, \
    AfeUpdate, GainLoopConfig, GainTrack, fine_gain, tentative_gain_error
from .eq import Equalizer
from .fe import FLAG_FREEZE, Word
from .fixed import field, sfield
from .itr import LATENCY as ITR_LATENCY, LoopState, TrackTiming
from .pqual import ACQ, OFF, SEARCH, PreambleConfig, QualifierTrack, zero_gain, zero_phase
from .tdet import TentativeDetector

FLAG_PRE = 8
ERROR_TAKE_DELAY = 2
FREQ_STATE_DELAY = 2
QUAL_WORD_DELAY = 1
QUAL_STATE_DELAY = 4
QUAL_STEP_DELAY = 4
QUAL_GAIN_DELAY = 6
QUAL_READ_DELAY = 3
QUAL_MISS_DELAY = 4


@dataclass
class Timeline:
    """A per-track value that changes at given cycles."""

    initial: object
    cycles: list = dataclass_field(default_factory=list)
    values: list = dataclass_field(default_factory=list)

    def set(self, cycle, value):
        if self.values and self.values[-1] == value:
            return
        if self.cycles and self.cycles[-1] == cycle:
            self.values[-1] = value
            return
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        index = bisect_right(self.cycles, cycle)
        return self.values[index - 1] if index else self.initial

    def any_in(self, low, high, values):
        """Whether the value is one of values in some cycle low < c <= high."""
        if high <= low:
            return False
        if self.at(low + 1) in values:
            return True
        begin = bisect_right(self.cycles, low + 1)
        end = bisect_right(self.cycles, high)
        return any(value in values for value in self.values[begin:end])


@dataclass
class LoopTrace:
    """Per-track record of the loops for lock measurements and tests.

    strobes holds (output cycle, strobe time, T_f, interpolant) of every
    interpolant, the strobe time in 2^-12 samples from the run's sample 0.
    """

    strobes: list = dataclass_field(default_factory=list)
    errors: list = dataclass_field(default_factory=list)
    steps: list = dataclass_field(default_factory=list)
    gain_loads: list = dataclass_field(default_factory=list)


class LoopLane:
    """Cycle model of rft_agc, rft_itr, rft_pqual, rft_eq and rft_tdet of one
    lane.

    image(slot) is the track's register view, itr_commands(slot) gives the
    PHASE_LOAD and TRK_PHASE_STEP pulses, coef_writes(slot) the FIR_COEF
    accesses and arm_cycles(slot) the SECTOR_ARM pulses.
    """

    def __init__(self, tracks_per_lane, fir_taps, image, itr_commands, coef_writes,
                 arm_cycles):
        self.tracks_per_lane = tracks_per_lane
        self.image = image
        self.itr_commands = itr_commands
        self.arm_cycles = arm_cycles
        self.tentative = TentativeDetector(
            tracks_per_lane,
            lambda slot, cycle: image(slot).value(regmap.DET_TARGET, cycle),
            lambda slot, cycle: self._enabled(slot, cycle))
        self.equalizer = Equalizer(tracks_per_lane, fir_taps, image, coef_writes,
                                   self.tentative)
        slots = range(4)
        self.timing = {slot: TrackTiming() for slot in slots}
        self.loop = {slot: LoopState() for slot in slots}
        self.qualifier = {slot: QualifierTrack() for slot in slots}
        self.qual_state = {slot: Timeline(OFF) for slot in slots}
        self.freq_state = {slot: Timeline(0) for slot in slots}
        self.enabled_before = {slot: False for slot in slots}
        self.traces = {slot: LoopTrace() for slot in slots}
        self.gain = {slot: GainTrack() for slot in slots}
        self.gain_pending = {slot: {"gerr": [], "derr": [], "load": []} for slot in slots}
        self.gain_state = {slot: Timeline((0, 0)) for slot in slots}
        self.gain_words = {slot: [] for slot in slots}
        # dd_on of the timing and the gain unit, and the cycle it was last
        # brought up to; both are set after reset
        self.itr_dd = {slot: (True, -1) for slot in slots}
        self.gain_dd = {slot: (True, -1) for slot in slots}
        self.afe_record = {}
        self.afe_enabled_before = {}
        self.afe = []
        self.agc_words = []
        self.itr_words = []
        self.eq_words = []
        self.slips = []

    def _enabled(self, slot, cycle):
        return (self.image(slot).value(regmap.TRK_CTRL, cycle) >> regmap.CTRL_ENABLE) & 1

    def run(self, fe_words):
        """Returns the agc, itr, eq and tentative words, one per cycle."""
        self.equalizer.start()
        commands = {}
        for slot in range(self.tracks_per_lane):
            loads, steps = self.itr_commands(slot)
            commands[slot] = [sorted(loads), sorted(steps)]
        arms = {slot: sorted(self.arm_cycles(slot)) for slot in range(self.tracks_per_lane)}
        self.pending_step = {slot: None for slot in range(4)}
        self.pending_load = {slot: False for slot in range(4)}
        self.qual_steps = {slot: [] for slot in range(4)}
        self.arrivals = {slot: [] for slot in range(4)}
        self.pending_error = {slot: None for slot in range(4)}
        self.previous_tentative = {slot: None for slot in range(4)}
        self.marks = {slot: [] for slot in range(4)}
        self.misses = {slot: [] for slot in range(4)}

        self.detections = []
        for fe_word in fe_words:
            self._resolve_detections(fe_word.cycle + 1)
            word = self._gain_word(fe_word)
            self.agc_words.append(word)
            slot = word.slot
            if slot >= self.tracks_per_lane:
                out = Word(word.cycle + ITR_LATENCY, slot, False)
            else:
                out = self._timing_word(word, commands[slot])
            self.itr_words.append(out)
            if slot < self.tracks_per_lane:
                self._qualifier_word(out, arms[slot])
            eq_word = self.equalizer.step(out)
            self.eq_words.append(eq_word)
            if slot < self.tracks_per_lane:
                tentative = self.equalizer.tentative_words[-1]
                if tentative.valid or not self._enabled(slot, eq_word.cycle):
                    self.arrivals[slot].append(("tdet", tentative.cycle, tentative))
                if tentative.valid:
                    self._tentative_gain_word(slot, tentative)
        self.itr_words.sort(key=lambda item: item.cycle)
        self.slips.sort()
        return self.agc_words, self.itr_words, self.eq_words, self.equalizer.tentative_words

    # gain

    def _tentative_gain_word(self, slot, tentative):
        """Gain error of a valid tentative word, with ERR_MIN read in the
        cycle the word arrives. The word waits until the gain unit's dd_on
        of its cycle is known."""
        agc_loop = self.image(slot).value(regmap.AGC_LOOP, tentative.cycle)
        error = tentative_gain_error(tentative.y, tentative.s, tentative.flags, FLAG_FREEZE,
                                     field(agc_loop, *ERR_MIN))
        self.gain_words[slot].append((tentative.cycle, error, tentative))

    def _gain_word(self, word):
        """The gain word of one front-end word, and the track's slot of the
        gain loop."""
        slot = word.slot
        cycle = word.cycle
        out_cycle = cycle + AGC_LATENCY
        if slot >= self.tracks_per_lane:
            return Word(out_cycle, slot, False)
        regs = self.image(slot)
        agc_cfg = regs.value(regmap.AGC_CFG, cycle)
        config = GainLoopConfig.from_register(regs.value(regmap.AGC_LOOP, cycle))
        ctrl = regs.value(regmap.TRK_CTRL, cycle)
        enabled = (ctrl >> regmap.CTRL_ENABLE) & 1
        track = self.gain[slot]

        # codes and gain of the word come from the state before the slot,
        # and the fine gain is chosen in the cycle before it
        vga = track.vga if config.loop_en else field(agc_cfg, 16, 8)
        chosen_on = (regs.value(regmap.TRK_CTRL, cycle - 1) >> regmap.CTRL_ENABLE) & 1 and \
            field(regs.value(regmap.AGC_LOOP, cycle - 1), *LOOP_EN)
        gain = track.gain >> 8 if chosen_on else field(regs.value(regmap.AGC_CFG, cycle - 1), 0, 10)
        codes = (vga, word.ofs_code)
        first = slot not in self.afe_record
        rising = enabled and not self.afe_enabled_before.get(slot, 1)
        if first or rising or self.afe_record[slot] != codes:
            self.afe.append(AfeUpdate(out_cycle, slot, vga, word.ofs_code))
            self.afe_record[slot] = codes
        self.afe_enabled_before[slot] = enabled
        value = fine_gain(word.value, gain) if word.valid else 0
        out = Word(out_cycle, slot, word.valid, value, word.flags if word.valid else 0)

        pending = self.gain_pending[slot]
        ready = [item for item in self.gain_words[slot] if item[0] < cycle]
        self.gain_words[slot] = self.gain_words[slot][len(ready):]
        for when, error, tentative in ready:
            if self._dd_on(self.gain_dd, slot, when, tentative) and error is not None:
                pending["derr"].append((when, error))
        taken = {}
        for source, items in pending.items():
            ready = [item for item in items if item[0] < cycle]
            taken[source] = ready[-1][1] if ready else None
            pending[source] = [item for item in items if item[0] >= cycle]
        if not enabled or not config.loop_en:
            track.load(agc_cfg)
        else:
            state = self.qual_state[slot].at(cycle)
            track.slot(config, state == SEARCH, state == ACQ,
                       bool((ctrl >> regmap.CTRL_ADAPT_HOLD) & 1),
                       word.valid and 0 in word.events, word.dropout,
                       taken["gerr"], taken["derr"], taken["load"])
        self.gain_state[slot].set(cycle + GAIN_STATE_DELAY, (track.gain >> 8, track.vga))
        return out

    # timing recovery

    def _take_arrivals(self, slot, cycle):
        """Resolve the error words that arrived up to cycle - 2 into the
        pending error, in the order of arrival."""
        arrivals = sorted((item for item in self.arrivals[slot]
                           if item[1] <= cycle - ERROR_TAKE_DELAY),
                          key=lambda item: (item[1], item[0] != "pqual"))
        self.arrivals[slot] = [item for item in self.arrivals[slot]
                               if item[1] > cycle - ERROR_TAKE_DELAY]
        for source, when, payload in arrivals:
            state = self.qual_state[slot].at(when)
            if source == "pqual":
                if state == ACQ:
                    self.pending_error[slot] = (payload[0], payload[1], True)
                continue
            if not self._enabled(slot, when):
                self.previous_tentative[slot] = None
                continue
            previous = self.previous_tentative[slot]
            self.previous_tentative[slot] = payload
            if not self._dd_on(self.itr_dd, slot, when, payload):
                continue
            if previous is None:
                continue
            z = payload.y * previous.s - previous.y * payload.s
            frozen = bool((payload.flags | previous.flags) & FLAG_FREEZE)
            self.pending_error[slot] = (z, frozen, False)

    def _dd_on(self, bits, slot, when, word):
        """dd_on of a unit after a valid tentative word that arrives in
        cycle when: cleared in every cycle with pqual_search or pqual_acq
        high, set by a word that carries FLAG_PRE."""
        on, checked = bits[slot]
        if self.qual_state[slot].any_in(checked, when, (SEARCH, ACQ)):
            on = False
        elif word.valid and word.flags & FLAG_PRE:
            on = True
        bits[slot] = (on, when)
        return on

    def _timing_word(self, word, commands):
        slot = word.slot
        cycle = word.cycle
        out_cycle = cycle + ITR_LATENCY
        loads, step_writes = commands
        regs = self.image(slot)
        while loads and loads[0] <= cycle:
            loads.pop(0)
            self.pending_load[slot] = True
        # a register step and a qualifier step share the pending step, the
        # later one wins and the qualifier's wins a tie
        steps = [(when, 0, sfield(value, 0, 16) * 128) for when, value in step_writes
                 if when <= cycle]
        del step_writes[:len(steps)]
        steps += [(when, 1, value) for when, value in self.qual_steps[slot] if when <= cycle]
        self.qual_steps[slot] = [item for item in self.qual_steps[slot] if item[0] > cycle]
        for _, _, value in sorted(steps):
            self.pending_step[slot] = value
        self._take_arrivals(slot, cycle)

        ctrl = regs.value(regmap.TRK_CTRL, cycle)
        if not (ctrl >> regmap.CTRL_ENABLE) & 1:
            self.timing[slot].disable()
            self.pending_step[slot] = None
            self.pending_load[slot] = False
            self.pending_error[slot] = None
            return Word(out_cycle, slot, False)
        if not word.valid:
            return Word(out_cycle, slot, False)

        timing = self.timing[slot]
        period_reg = field(regs.value(regmap.TRK_BIT_PERIOD, cycle), 0, 24)
        start = field(regs.value(regmap.TRK_START_PHASE, cycle), 0, 16)
        restart = not timing.run or self.pending_load[slot]
        error = self.pending_error[slot]
        self.pending_error[slot] = None
        hold = (ctrl >> regmap.CTRL_ADAPT_HOLD) & 1
        period, p, loop_slip = self.loop[slot].frame(
            regs.value(regmap.ITR_LOOP, cycle), regs.value(regmap.ITR_SLIP, cycle),
            period_reg, restart, None if restart else error, hold)
        adjust = (self.pending_step[slot] or 0) + p
        result, slip = timing.frame(word.value, word.flags, period, start, 0,
                                    self.pending_load[slot], adjust, loop_slip)
        self.pending_step[slot] = None
        self.pending_load[slot] = False
        self.freq_state[slot].set(cycle + FREQ_STATE_DELAY, period)
        if slip:
            self.slips.append((out_cycle, slot))
        if result is None:
            return Word(out_cycle, slot, False)
        value, flags = result
        self.traces[slot].strobes.append((out_cycle, timing.strobe, period, value))
        marks = self.marks[slot]
        if marks and marks[0] <= out_cycle - 1:
            marks.pop(0)
            flags |= FLAG_PRE
        return Word(out_cycle, slot, True, value, flags)

    # preamble qualifier

    def _resolve_detections(self, cycle):
        """Step and gain of the detections whose T and g0 are read before
        cycle, which the units' words up to cycle - 1 have set."""
        waiting = []
        for found, slot, (i, q, magnitude), pre_amp in self.detections:
            read = found + QUAL_READ_DELAY
            if read >= cycle:
                waiting.append((found, slot, (i, q, magnitude), pre_amp))
                continue
            step, _ = zero_phase(i, q, self.freq_state[slot].at(read))
            gain = zero_gain(magnitude, self.gain_state[slot].at(read)[0], pre_amp)
            self.qual_steps[slot].append((found + QUAL_STEP_DELAY, step))
            self.traces[slot].steps.append((found + QUAL_STEP_DELAY, step))
            self.traces[slot].gain_loads.append((found + QUAL_GAIN_DELAY, gain))
            self.gain_pending[slot]["load"].append((found + QUAL_GAIN_DELAY, gain))
        self.detections = waiting

    def _qualifier_word(self, itr_word, arms):
        slot = itr_word.slot
        cycle = itr_word.cycle
        regs = self.image(slot)
        config = PreambleConfig.from_register(regs.value(regmap.PRE_CFG, cycle))
        enabled = bool(self._enabled(slot, cycle)) and config.enabled
        qualifier = self.qualifier[slot]
        armed = False
        while arms and arms[0] < cycle:
            arms.pop(0)
            armed = True
        if not enabled:
            qualifier.off()
        elif armed or not self.enabled_before[slot]:
            qualifier.arm()
        self.enabled_before[slot] = enabled
        if itr_word.valid and enabled:
            window = field(regs.value(regmap.PRE_SEARCH, cycle + QUAL_READ_DELAY),
                           regmap.PRE_SEARCH_WINDOW_LSB, regmap.PRE_SEARCH_WINDOW_W)
            out = qualifier.interpolant(itr_word.value, itr_word.flags, config, window)
            when = cycle + QUAL_WORD_DELAY
            if out.miss:
                self.misses[slot].append(cycle + QUAL_MISS_DELAY)
            if out.detection is not None:
                self.detections.append((cycle, slot, out.detection, config.pre_amp))
            if out.terr is not None:
                self.arrivals[slot].append(("pqual", when, out.terr))
                self.traces[slot].errors.append((when, out.terr))
            if out.gerr is not None:
                self.gain_pending[slot]["gerr"].append((when, out.gerr))
            if out.mark_after:
                self.marks[slot].append(when)
        self.qual_state[slot].set(cycle + QUAL_STATE_DELAY, qualifier.state)
