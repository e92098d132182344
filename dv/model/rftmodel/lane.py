"""One lane from ADC samples and register writes to the detector output.

The chain is fe -> agc -> itr -> eq -> sova, each unit a cycle model that
passes one word per cycle to the next, so every word carries the cycle in
which the unit sends it and the slot it belongs to.
"""

from dataclasses import dataclass, field

from . import regmap
from .fe import FrontEnd
from .frm import Framing
from .loops import LoopLane
from .ppp import PostProcessor
from .sova import Detector


@dataclass
class RegisterTiming:
    """Cycles from a logged APB write to the point where a unit sees it.

    image: the per-track register image, command: the command pulses
    (PHASE_LOAD, TRK_PHASE_STEP), unit_bus: the unit register bus request
    (FIR_COEF, DET_COMMIT). The logged cycle is taken as that point itself
    unless told otherwise.
    """

    image: int = 0
    command: int = 0
    unit_bus: int = 0


class ShiftedRegisters:
    """A TrackRegisters view whose writes appear a fixed number of cycles later."""

    def __init__(self, registers, delay):
        self.registers = registers
        self.delay = delay

    def value(self, offset, cycle):
        return self.registers.value(offset, cycle - self.delay)


def phase_commands(registers, timing):
    loads = [cycle + timing.command
             for cycle, _ in registers.command_writes(regmap.CTRL_PHASE_LOAD)]
    steps = [(cycle + timing.command, data)
             for cycle, data in registers.command_writes(regmap.TRK_PHASE_STEP)]
    return loads, steps


def coefficient_writes(registers, fir_taps, timing):
    writes = []
    for tap in range(fir_taps):
        offset = regmap.FIR_COEF_BASE + 4 * tap
        for cycle, value in registers.changes(offset):
            writes.append((cycle + timing.unit_bus, tap, value))
    return sorted(writes)


def detector_commits(registers, timing):
    """(cycle, context, P1, P2, ADD, WEIGHT, TB0, TB1) of every DET_COMMIT."""
    stage_offsets = (regmap.DET_STAGE_P1, regmap.DET_STAGE_P2, regmap.DET_STAGE_ADD,
                     regmap.DET_STAGE_WEIGHT, regmap.DET_STAGE_TB0, regmap.DET_STAGE_TB1)
    commits = []
    for cycle, data in registers.command_writes(regmap.DET_COMMIT):
        values = [registers.value(offset, cycle) for offset in stage_offsets]
        commits.append((cycle + timing.unit_bus, data & 0xF, *values))
    return commits


def sector_arms(registers, timing):
    """Cycles of the SECTOR_ARM pulses as the units see them."""
    return [cycle + timing.command
            for cycle, _ in registers.command_writes(regmap.CTRL_SECTOR_ARM)]


def context_resets(registers, timing):
    """Cycles of the CTX_RESET pulses as the detector sees them."""
    return [cycle + timing.command
            for cycle, _ in registers.command_writes(regmap.CTRL_CTX_RESET)]


@dataclass
class LaneStreams:
    fe: list
    afe: list
    agc: list
    itr: list
    eq: list
    bmu: list
    acs: list
    sova: list
    frm: dict
    frm_events: dict
    itr_slips: list = field(default_factory=list)
    tdet: list = field(default_factory=list)
    loops: object = None
    # post-processor output, the words that the segment buffer takes
    ppp: dict = None
    ppp_events: dict = None

    @property
    def segment_words(self):
        return self.ppp if self.ppp is not None else self.frm


def run_lane(adc, replay, lane, timing=None, slot_phase=0, post=False):
    """Run one lane. adc is the lane's dump rows (cycle, sample, frame).
    post puts the post-processor between framing and the segments."""
    timing = timing or RegisterTiming()
    tracks_per_lane = replay.tracks_per_lane

    def image(slot):
        return ShiftedRegisters(replay.track(lane, slot), timing.image)

    fe_words = FrontEnd(tracks_per_lane, image, slot_phase).run(adc)
    # loops: gain, timing recovery, qualifier, equalizer and tentative
    # detector close through each other, so they run together cycle by cycle
    loops = LoopLane(
        tracks_per_lane, replay.fir_taps, image,
        lambda slot: phase_commands(replay.track(lane, slot), timing),
        lambda slot: coefficient_writes(replay.track(lane, slot), replay.fir_taps, timing),
        lambda slot: sector_arms(replay.track(lane, slot), timing))
    agc_words, itr_words, eq_words, tdet_words = loops.run(fe_words)
    afe = loops.afe
    bmu, acs, sova = Detector(
        tracks_per_lane, image,
        lambda slot: detector_commits(replay.track(lane, slot), timing),
        lambda slot: context_resets(replay.track(lane, slot), timing)).run(eq_words)
    framing_unit = Framing(
        tracks_per_lane, image,
        lambda slot: sector_arms(replay.track(lane, slot), timing),
        lambda slot: loops.misses[slot])
    framing, framing_events = framing_unit.run(sova)
    streams = LaneStreams(fe_words, afe, agc_words, itr_words, eq_words, bmu, acs, sova,
                          framing, framing_events, loops.slips, tdet_words, loops)
    if post:
        streams.ppp, streams.ppp_events = PostProcessor(
            tracks_per_lane, image,
            lambda offset, cycle: replay.global_value(offset, cycle - timing.image)).run(
                framing_unit.decisions)
    return streams


def run_lane_epochs(adc, writes, params, lane, resets=(), timing=None, slot_phase=0,
                    post=False):
    """Run one lane across block resets.

    resets lists (assert cycle, first cycle out of reset) of the resets after
    the first. Each stretch between resets starts from reset state with the
    writes made in it, the front end's slot counter restarts at zero in the
    first cycle out of reset, and words that would leave after the next reset
    asserts are lost. Returns the LaneStreams of every stretch, in order.
    """
    from .regmap import RegisterReplay

    bounds = []
    start = adc[0][0] if adc else 0
    for asserted, released in sorted(resets):
        bounds.append((start, asserted))
        start = released
    bounds.append((start, None))
    stretches = []
    for begin, end in bounds:
        rows = [row for row in adc if row[0] >= begin and (end is None or row[0] < end)]
        if not rows:
            continue
        replay = RegisterReplay(*params, [write for write in writes
                                          if write[0] >= begin and (end is None or write[0] < end)])
        phase = (slot_phase - begin) % 4
        streams = run_lane(rows, replay, lane, timing, phase, post)
        if end is not None:
            streams = _cut(streams, end)
        stretches.append(streams)
    return stretches


def _cut(streams, end):
    def keep(items, cycle_of):
        return [item for item in items if cycle_of(item) < end]

    def word_cycle(word):
        return word.cycle

    def tuple_cycle(item):
        return item[0]

    return LaneStreams(
        keep(streams.fe, word_cycle), keep(streams.afe, word_cycle),
        keep(streams.agc, word_cycle), keep(streams.itr, word_cycle),
        keep(streams.eq, word_cycle), keep(streams.bmu, tuple_cycle),
        keep(streams.acs, tuple_cycle), keep(streams.sova, word_cycle),
        {slot: keep(words, tuple_cycle) for slot, words in streams.frm.items()},
        {slot: keep(events, tuple_cycle) for slot, events in streams.frm_events.items()},
        keep(streams.itr_slips, tuple_cycle), keep(streams.tdet, word_cycle), streams.loops,
        None if streams.ppp is None else
        {slot: keep(words, tuple_cycle) for slot, words in streams.ppp.items()},
        None if streams.ppp_events is None else
        {slot: keep(events, tuple_cycle) for slot, events in streams.ppp_events.items()})
