"""PRE of the itr_mixed test: ratios shuffled over the tracks, the range ends and period changes in a run."""

import numpy as np

from itr_stim import PERIOD_MAX, PERIOD_MIN, SLOTS, Stimulus, arguments, period_of, recorded_signal, write_case


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 3000
    stim = Stimulus(frames * SLOTS, rng)
    ratios = [0.995, 0.24, 0.5, 0.96]
    rng.shuffle(ratios)
    changes = [PERIOD_MIN, PERIOD_MAX, period_of(0.7), period_of(0.33)]
    for slot in range(SLOTS):
        period = period_of(ratios[slot])
        stim.set_period(slot, period)
        stim.set_start(slot, (0, 0xFFFF, 0x8000, int(rng.integers(0, 1 << 16)))[slot])
        stim.enable(slot, 1 + slot)
        stim.play(slot, recorded_signal(rng, frames, period), first=1 + slot)
        stim.random_flags(slot, 0.002)
        # the period of a running track changes twice
        stim.set_period(slot, changes[slot], first=1000 + 37 * slot)
        stim.set_period(slot, period, first=2000 + 53 * slot)
    write_case(stim, args.dir)


if __name__ == "__main__":
    main()
