"""PRE of the itr_ratios test: one track at each of the ratios 0.24, 0.5, 0.96 and 0.995."""

import numpy as np

from itr_stim import SLOTS, Stimulus, arguments, period_of, recorded_signal, write_case


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 2500
    stim = Stimulus(frames * SLOTS, rng)
    for slot, ratio in enumerate((0.24, 0.5, 0.96, 0.995)):
        period = period_of(ratio)
        stim.set_period(slot, period)
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.enable(slot, 2)
        stim.play(slot, recorded_signal(rng, frames, period), first=2)
        stim.random_flags(slot, 0.003)
    stim.flag_between_strobes(0, 2, 12)
    write_case(stim, args.dir, require=("flagged",))


if __name__ == "__main__":
    main()
