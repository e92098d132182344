"""PRE of the random equalizer tests: traffic, error words, accesses and hold on every track."""

import numpy as np

import eq_model as model
from eq_stim import SLOTS, Scenario, arguments, random_traffic, write_case


def random_case(args, taps):
    rng = np.random.default_rng(args.seed)
    frames = 3000
    scenario = Scenario(frames, taps, rng)
    random_traffic(scenario, rng)
    for slot in range(SLOTS):
        scenario.set_ctrl(slot, 2, model.CTRL_ENABLE)
        scenario.tdet_first[slot] = 2
        # LMS on with a new step every few hundred frames, sometimes held
        frame = 4
        while frame < frames:
            span = int(rng.integers(50, 400))
            cfg = model.EQ_LMS_EN * int(rng.random() < 0.8)
            cfg |= int(rng.integers(0, 8)) << model.EQ_STEP_LSB
            cfg |= int(rng.integers(0, 1 << 20)) << 8
            scenario.set_eq_cfg(slot, frame, cfg, frame + span)
            if rng.random() < 0.2:
                scenario.set_ctrl(slot, frame, model.CTRL_ENABLE | model.CTRL_ADAPT_HOLD,
                                  frame + span // 2)
            frame += span
        for frame in rng.integers(10, frames, 40):
            scenario.tdet_off[slot].add(int(frame))
    # one track goes dark for a while and comes back
    scenario.set_ctrl(3, 1200, 0, 1400)
    for frame in range(1200, 1400):
        scenario.words[3][frame] = (0, 0, 0)
    scenario.tdet_off[3].update(range(1200, 1420))
    # accesses: random, and some aimed at the slot of an error word
    cycle = 40
    while cycle < frames * SLOTS - 200:
        slot = int(rng.integers(0, SLOTS))
        index = int(rng.integers(0, taps + 2)) % 16
        write = int(rng.random() < 0.5)
        scenario.access(cycle, write, slot, index, int(rng.integers(0, 1 << 32)))
        cycle += int(rng.integers(4, 40))
    write_case(scenario, args.dir, require=("updates", "skipped", "reads", "writes"))


if __name__ == "__main__":
    random_case(arguments(), 10)
