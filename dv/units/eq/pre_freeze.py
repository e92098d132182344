"""PRE of eq_freeze: a run of frozen interpolants must hold the coefficients over every error word whose regressor holds one."""

import sys

import numpy as np

import eq_model as model
from eq_stim import RESET_CYCLES, SLOTS, Scenario, arguments, random_traffic, write_case

TAPS = 10
FROZEN_WORDS = 4
READ_TAPS = (0, 2, 3, 4, 6, 8, 9)


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 400
    scenario = Scenario(frames, TAPS, rng)
    random_traffic(scenario, rng, skip=0.0, flag_rate=0.0)
    for slot in range(SLOTS):
        scenario.set_ctrl(slot, 1, model.CTRL_ENABLE)
        scenario.set_eq_cfg(slot, 1, model.EQ_LMS_EN | (1 << model.EQ_STEP_LSB))
        scenario.tdet_first[slot] = 1

    # Words enter from frame 1, so step k enters in frame k + 1 and its error
    # word arrives in frame k + TDET_DELAY + 3. Only the regressor carries
    # the flags, the error words do not.
    slot = 2
    first = 200
    for step in range(first, first + FROZEN_WORDS):
        valid, sample, _ = scenario.words[slot][step + 1]
        scenario.words[slot][step + 1] = (valid, sample, model.FLAG_FREEZE)
    still_from = first + model.TDET_DELAY + 3
    still_to = first + FROZEN_WORDS - 1 + TAPS - 1 + model.TDET_DELAY + 4
    issue = RESET_CYCLES + (still_from - 1) * SLOTS + slot + 1
    for index in READ_TAPS:
        scenario.access(issue, 0, slot, index)
    for index in READ_TAPS:
        scenario.access(issue, 0, slot, index)
    write_case(scenario, args.dir, require=("updates", "reads"))

    # the checks of the chapter rule, on the model's answers
    count = len(READ_TAPS)
    before, after = scenario.ack_data[:count], scenario.ack_data[count:]
    served_last = scenario.ack_cycles[-1]
    if (served_last - RESET_CYCLES) // SLOTS > still_to:
        print("FAIL: the reads did not fit in the frozen window")
        sys.exit(1)
    if before != after:
        print(f"FAIL: coefficients moved in the frozen window: {before} then {after}")
        sys.exit(1)
    print(f"frozen window frames {still_from} to {still_to}, taps {list(READ_TAPS)} read twice: {before}")


if __name__ == "__main__":
    main()
