"""PRE of the itr_random tests: random ratios, commands, flags, invalid words, enables and full-scale
bursts on every track, drawn from the seed."""

import numpy as np

from itr_stim import (FLAG_ERASE, FLAG_FREEZE, FLAG_SLIP, PERIOD_MAX, PERIOD_MIN, SLOTS, Stimulus, arguments,
                      recorded_signal, write_case)


def random_case(args, tracks_per_lane=SLOTS):
    rng = np.random.default_rng(args.seed)
    frames = 3000
    stim = Stimulus(frames * SLOTS, rng, tracks_per_lane)
    for slot in range(SLOTS):
        period = int(rng.integers(PERIOD_MIN, PERIOD_MAX + 1))
        stim.set_period(slot, period)
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        signal = recorded_signal(rng, frames, period)
        for _ in range(4):
            first = int(rng.integers(0, frames - 16))
            signal[first:first + 8] = rng.choice([-512, 511], 8)
        stim.play(slot, signal)
        stim.random_flags(slot, 0.004, (FLAG_ERASE | FLAG_FREEZE, FLAG_FREEZE, FLAG_SLIP))
        stim.invalidate(slot, rng.integers(0, frames, 20))
        frame = int(rng.integers(0, 40))
        while frame < frames:
            length = int(rng.integers(20, 900))
            stim.enable(slot, frame, frame + length)
            frame += length + int(rng.integers(1, 30))
        for _ in range(int(rng.integers(20, 80))):
            stim.phase_step(slot, int(rng.integers(0, stim.cycles - 16)), int(rng.integers(0, 1 << 16)))
        for _ in range(int(rng.integers(3, 12))):
            stim.phase_load(slot, int(rng.integers(0, stim.cycles - 16)))
        for _ in range(3):
            stim.set_period(slot, int(rng.integers(PERIOD_MIN, PERIOD_MAX + 1)), int(rng.integers(0, frames)))
    stim.reset(int(rng.integers(4000, 8000)), int(rng.integers(8001, 8010)))
    write_case(stim, args.dir)


if __name__ == "__main__":
    random_case(arguments())
