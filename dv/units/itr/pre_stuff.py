"""PRE of the itr_stuff test: stuffs forced by negative phase steps, slips with a full backlog, lost
strobes, skips forced by positive steps and the accumulator limit."""

import numpy as np

from itr_stim import SLOTS, Stimulus, arguments, period_of, recorded_signal, step_code, write_case


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 2400
    stim = Stimulus(frames * SLOTS, rng)
    periods = [period_of(0.995), period_of(0.96), period_of(0.2), period_of(0.5)]
    for slot in range(SLOTS):
        stim.set_period(slot, periods[slot])
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.enable(slot, 1)
        stim.play(slot, recorded_signal(rng, frames, periods[slot]), first=1)
        stim.random_flags(slot, 0.002)

    # Near ratio 1 a backlog waits up to 200 frames, so a second step of
    # -0.6 soon after a stuff finds it full. A step of -0.6 never pushes a
    # strobe beyond the history, so every slip of slot 0 has a full backlog.
    for frame in range(150, 2250, 50):
        stim.phase_step(0, stim.cycle(0, frame), step_code(-0.6))
        stim.phase_step(0, stim.cycle(0, frame + 3), step_code(-0.6))

    # lost strobes, skips, steps in every cycle of the frame, and two writes
    # before one word
    for frame, samples in ((200, -2.0), (400, -1.5), (600, 1.5), (800, -0.9), (1000, -1.0)):
        stim.phase_step(1, stim.cycle(1, frame), step_code(samples))
    for index, frame in enumerate(range(1100, 2200, 60)):
        offset = index % SLOTS
        stim.phase_step(1, stim.cycle(1, frame) + offset, step_code(float(rng.uniform(-1.2, -0.2))))
    stim.phase_step(1, stim.cycle(1, 2250) - 3, step_code(1.0))
    stim.phase_step(1, stim.cycle(1, 2250) - 1, step_code(-0.8))

    # large positive steps pile up against the accumulator limit
    for frame in range(500, 512):
        stim.phase_step(2, stim.cycle(2, frame), 0x7FFF)
    for frame in range(900, 904):
        stim.phase_step(2, stim.cycle(2, frame), 0x8000)

    # random steps over the full range
    for frame in range(100, 2300, 7):
        stim.phase_step(3, stim.cycle(3, frame) - int(rng.integers(0, 4)), int(rng.integers(0, 1 << 16)))

    write_case(stim, args.dir, require=("slips_slot0", "slips_slot1", "slip_flags"))


if __name__ == "__main__":
    main()
