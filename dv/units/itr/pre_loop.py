"""PRE of the itr_loop tests: the timing loop on every track with random error words from the
tentative detector and the qualifier, random gains, slip fields, holds, qualifier levels, zero-phase
steps and preamble marks, drawn from the seed."""

import numpy as np

from itr_stim import (FLAG_ERASE, FLAG_FREEZE, FLAG_PRE, PERIOD_MAX, PERIOD_MIN, SLOTS, Stimulus,
                      arguments, recorded_signal, step_code, write_case)

ONE = 1 << 21
CTRL_ADAPT_HOLD = 1 << 2


def loop_word(rng, gentle):
    """ITR_LOOP with LOOP_EN set: gentle gains keep the strobes near the signal."""
    low_p, low_i = (4, 10) if gentle else (0, 0)
    fields = [int(rng.integers(low_p, 21)), int(rng.integers(low_i, 26)),
              int(rng.integers(low_p, 21)), int(rng.integers(low_i, 26))]
    noise = int(rng.integers(0, 1 << 32)) & ~0x3FF3FF01
    return (1 | fields[0] << 8 | fields[1] << 13 | fields[2] << 20 | fields[3] << 25 | noise)


def levels(rng, frames, stim, slot, array):
    """Piecewise-constant level of one slot in a per-cycle bit vector."""
    frame = 0
    on = bool(rng.integers(0, 2))
    while frame < frames:
        length = int(rng.integers(30, 500))
        if on:
            first = stim.cycle(slot, frame)
            last = min(stim.cycles, stim.cycle(slot, frame + length))
            array[first:last] |= 1 << slot
        on = not on
        frame += length


def random_loop_case(args, tracks_per_lane=SLOTS):
    rng = np.random.default_rng(args.seed)
    frames = 3000
    stim = Stimulus(frames * SLOTS, rng, tracks_per_lane)
    n = stim.cycles
    for slot in range(SLOTS):
        period = int(rng.integers(PERIOD_MIN, PERIOD_MAX + 1))
        stim.set_period(slot, period)
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.enable(slot, int(rng.integers(1, 20)))
        stim.play(slot, recorded_signal(rng, frames, period))
        stim.random_flags(slot, 0.003, (FLAG_ERASE | FLAG_FREEZE, FLAG_FREEZE))
        stim.invalidate(slot, rng.integers(0, frames, 10))
        stim.ctrl[slot, :] &= ~CTRL_ADAPT_HOLD
        stim.set_loop(slot, loop_word(rng, gentle=slot < 2))
        stim.set_slip(slot, int(rng.integers(0, 9)) | int(rng.integers(0, 1 << 12)) << 16)

        # loop and slip fields change in mid-run, and the loop goes off for a while
        change = stim.cycle(slot, int(rng.integers(500, 2500)))
        stim.set_loop(slot, loop_word(rng, gentle=slot < 2), change)
        off = int(rng.integers(200, 2600))
        stim.loop[slot, stim.cycle(slot, off):stim.cycle(slot, off + 60)] &= ~1
        stim.set_slip(slot, int(rng.integers(1, 6)) | int(rng.integers(0, 200)) << 16,
                      stim.cycle(slot, int(rng.integers(500, 2500))))

        # adaptation holds and a restart
        hold = int(rng.integers(100, 2800))
        stim.ctrl[slot, stim.cycle(slot, hold):stim.cycle(slot, hold + 40)] |= CTRL_ADAPT_HOLD
        stim.phase_load(slot, stim.cycle(slot, int(rng.integers(300, 2800))) - int(rng.integers(0, 4)))

        levels(rng, frames, stim, slot, stim.pqual_acq)
        levels(rng, frames, stim, slot, stim.pqual_search)
        levels(rng, frames, stim, slot, stim.pre_mark)

        # zero-phase steps and register steps
        for frame in rng.integers(50, frames - 50, 6):
            value = int(rng.integers(0, int(0.75 * period)))
            stim.qualifier_step(slot, stim.cycle(slot, int(frame)) - int(rng.integers(0, 4)), value)
        for frame in rng.integers(50, frames - 50, 4):
            stim.phase_step(slot, stim.cycle(slot, int(frame)) + 1, step_code(float(rng.uniform(-1.0, 1.0))))

    # error words in random cycles
    busy = rng.random(n) < 0.3
    stim.tdet_valid[busy] = 1
    stim.tdet_track[:] = rng.integers(0, SLOTS, n)
    stim.tdet_y[:] = rng.integers(-128, 128, n)
    stim.tdet_s[:] = rng.integers(-512, 512, n)
    stim.tdet_flags[:] = np.where(rng.random(n) < 0.05, FLAG_FREEZE, 0)
    # marked words end the wait for tracking after a qualifier level
    stim.tdet_flags[:] |= np.where(rng.random(n) < 0.02, FLAG_PRE, 0)
    busy = rng.random(n) < 0.3
    stim.terr_valid[busy] = 1
    stim.terr_track[:] = rng.integers(0, SLOTS, n)
    stim.terr[:] = rng.integers(-2048, 2048, n)
    stim.terr_freeze[:] = rng.random(n) < 0.05

    # a qualifier step and a register step in one cycle
    cycle = stim.cycle(0, 1500)
    stim.qualifier_step(0, cycle, ONE // 4)
    stim.phase_step(0, cycle, step_code(-0.5))

    stim.reset(stim.cycle(0, 2700) + 1, stim.cycle(0, 2703))
    write_case(stim, args.dir, require=("loop_frames", "slips", "pre_flags"))


if __name__ == "__main__":
    random_loop_case(arguments())
