"""PRE of eq_access: coefficient accesses that meet LMS updates of the same and other tracks, and resets."""

import numpy as np

import eq_model as model
from eq_stim import RESET_CYCLES, SLOTS, Scenario, arguments, random_traffic, write_case


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 1600
    taps = 10
    main_tap = taps // 2
    scenario = Scenario(frames, taps, rng)
    random_traffic(scenario, rng, skip=0.0, flag_rate=0.0)
    for slot in range(SLOTS):
        scenario.set_ctrl(slot, 1, model.CTRL_ENABLE)
        scenario.set_eq_cfg(slot, 1, model.EQ_LMS_EN | ((slot + 2) << model.EQ_STEP_LSB))
        scenario.tdet_first[slot] = 1

    def cycle_of(frame, slot):
        return RESET_CYCLES + frame * SLOTS + slot

    # Every track gets an error word in every frame, so each write below
    # meets an update of its own track in the serving slot, and the other
    # tracks update in the cycles around it.
    frame = 40
    for round_index in range(60):
        slot = round_index % SLOTS
        index = [main_tap, main_tap - 1, main_tap + 1, 0, taps - 1, 12][round_index % 6]
        value = int(rng.integers(-300, 300)) & 0x3FF
        issue = cycle_of(frame, slot) - int(rng.integers(1, 5))
        scenario.access(issue, 1, slot, index, value)
        scenario.access(issue + 8, 0, slot, index)
        scenario.access(issue + 16, 0, (slot + 1) % SLOTS, index)
        frame += 20

    # a reset in mid traffic, with an access in the first cycle after it
    scenario.resets.update(range(1300, 1304))
    scenario.access(cycle_of(1304, 0), 0, 2, main_tap)
    scenario.access(cycle_of(1304, 0) + 1, 1, 1, main_tap - 1, 0x3F0)
    for slot in range(SLOTS):
        scenario.tdet_off[slot].update(range(1300, 1310))
    write_case(scenario, args.dir, require=("updates", "reads", "writes"))


if __name__ == "__main__":
    main()
