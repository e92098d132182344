"""PRE of the itr_restart test: ENABLE toggling, PHASE_LOAD, invalid words in a run, commands of a
disabled track and a reset in mid-traffic with commands in the first cycle after it."""

import numpy as np

from itr_stim import SLOTS, Stimulus, arguments, period_of, recorded_signal, step_code, write_case


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 2400
    stim = Stimulus(frames * SLOTS, rng)
    periods = [period_of(0.96), period_of(0.5), period_of(0.24), period_of(0.995)]
    for slot in range(SLOTS):
        stim.set_period(slot, periods[slot])
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.play(slot, recorded_signal(rng, frames, periods[slot]))
        stim.random_flags(slot, 0.003)

    # slot 0: runs of different length, a new start phase and period per run
    for first, last, start, ratio in ((3, 400, 0x1000, 0.96), (420, 421, 0x2000, 0.96),
                                      (430, 900, 0xF000, 0.6), (905, 2300, 0x0, 0.96)):
        stim.enable(0, first, last)
        stim.set_start(0, start, first)
        stim.set_period(0, period_of(ratio), first)

    # slot 1: PHASE_LOAD in the word's cycle, one cycle before and after, and
    # while disabled; a step taken with a restart; invalid words in a run
    stim.enable(1, 5, 1500)
    stim.enable(1, 1510)
    for frame, offset in ((200, 0), (260, -1), (320, 1), (380, -3)):
        stim.phase_load(1, stim.cycle(1, frame) + offset)
    stim.phase_load(1, stim.cycle(1, 1505))
    stim.phase_step(1, stim.cycle(1, 1505), step_code(-0.5))
    stim.phase_step(1, stim.cycle(1, 1530), step_code(0.25))
    stim.phase_load(1, stim.cycle(1, 700))
    stim.phase_step(1, stim.cycle(1, 700), step_code(-0.7))
    stim.invalidate(1, range(100, 104))
    stim.invalidate(1, range(500, 502))
    stim.phase_step(1, stim.cycle(1, 500), step_code(-0.4))
    stim.phase_load(1, stim.cycle(1, 501))
    stim.set_start(1, 0x4000, 1000)
    stim.phase_load(1, stim.cycle(1, 1000))

    # slot 2: enabled before its first valid word, with commands pending
    stim.valid[stim.frame_cycles(2, 0, 60)] = 0
    stim.enable(2, 10)
    stim.phase_step(2, stim.cycle(2, 20), step_code(0.5))
    stim.phase_load(2, stim.cycle(2, 30))

    # slot 0: stuffs whose backlog waits through invalid words or meets a
    # PHASE_LOAD
    for index, frame in enumerate(range(1000, 2200, 40)):
        stim.phase_step(0, stim.cycle(0, frame), step_code(-0.6))
        if index % 2:
            stim.phase_load(0, stim.cycle(0, frame + 4))
        else:
            stim.invalidate(0, range(frame + 1, frame + 3))

    # slot 3: toggles every few frames, with commands while it is disabled,
    # and like the front end's words its words are invalid while disabled
    stim.invalidate(3, range(stim.frames))
    for first in range(50, 2200, 97):
        last = first + int(rng.integers(1, 90))
        stim.enable(3, first, last)
        stim.valid[stim.frame_cycles(3, first, last)] = 1
        stim.phase_step(3, stim.cycle(3, first + 3), step_code(-0.6))
        stim.phase_step(3, stim.cycle(3, last) + 1, step_code(-1.5))
        stim.phase_load(3, stim.cycle(3, last) + 2)

    # reset in mid-traffic, with a word and commands in the first cycle after it
    stim.reset(7001, 7010)
    for slot in range(SLOTS):
        stim.phase_load(slot, 7003)
        stim.phase_step(slot, 7005, step_code(-1.0))
    stim.phase_load(2, 7010)
    stim.phase_step(2, 7010, step_code(-0.5))
    stim.phase_step(1, 7011, step_code(0.5))

    write_case(stim, args.dir)


if __name__ == "__main__":
    main()
