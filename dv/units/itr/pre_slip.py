"""PRE of the itr_slip test: the hold and window slip tests of the timing loop.

Slot 0 reads tape 0.1% off nominal with the period register at nominal and holds the loop for 600
error words, which must report a slip. Slot 1 reads tape 1% off with the period register set to
that offset and holds for 60 words, which must not. Slot 2 gets a run of same-sign errors that pull
the strobes by more than half a bit inside one window, and slot 3 the same errors spread thinly
enough that no window reaches half a bit. The hold test counts predicted drift, so in this open-loop
unit test the tape offsets only set the scene."""

import numpy as np

from itr_stim import FLAG_FREEZE, SLOTS, Stimulus, arguments, period_of, recorded_signal, write_case

BOUND = 66
# KP_TRK 14, KI_TRK 20 for slots 0 and 1, KP_TRK 9 for the window slots
LOOP_HOLD = 1 | 14 << 20 | 20 << 25
LOOP_WINDOW = 1 | 9 << 20 | 24 << 25


def error_words(stim, slot, first, count, ratio, frozen, y, s):
    """One tentative detector word per bit of the slot from frame `first` on."""
    phase = 0.0
    frame = first
    sent = 0
    while sent < count:
        phase += ratio
        if phase >= 1.0:
            phase -= 1.0
            cycle = stim.cycle(slot, frame) + 1
            stim.tdet_valid[cycle] = 1
            stim.tdet_track[cycle] = slot
            stim.tdet_y[cycle] = y(sent)
            stim.tdet_s[cycle] = s(sent)
            stim.tdet_flags[cycle] = FLAG_FREEZE if frozen(sent) else 0
            sent += 1
        frame += 1
    return frame


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 3200
    stim = Stimulus(frames * SLOTS, rng)
    ratio = 0.6
    nominal = period_of(ratio)
    offsets = (1.001, 1.01, 1.0, 1.0)
    for slot in range(SLOTS):
        real = round(nominal * offsets[slot])
        stim.set_period(slot, real if slot == 1 else nominal)
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.enable(slot, 1)
        stim.play(slot, recorded_signal(rng, frames, real), first=1)
        stim.ctrl[slot, :] &= ~(1 << 2)
        stim.set_loop(slot, LOOP_HOLD if slot < 2 else LOOP_WINDOW)
        stim.set_slip(slot, BOUND << 16 | (0 if slot < 2 else 6))

    def small(_):
        return int(rng.integers(-3, 4))

    # holds of 600 and 60 words between unfrozen words
    for slot, hold in ((0, 600), (1, 60)):
        frame = error_words(stim, slot, 20, 200, ratio, lambda k: False, small, small)
        frame = error_words(stim, slot, frame, hold, ratio, lambda k: True, small, small)
        error_words(stim, slot, frame, 300, ratio, lambda k: False, small, small)

    # Same-sign errors: (s, y) turning by a quarter turn per word gives
    # y_k * s_k-1 - y_k-1 * s_k = 100 * 100 for every pair.
    turn_s = (100, 0, -100, 0)
    turn_y = (0, 100, 0, -100)
    error_words(stim, 2, 20, 200, ratio, lambda k: False, lambda k: turn_y[k % 4],
                lambda k: turn_s[k % 4])
    # one such pair every 80 words, so no window of 64 words holds two
    error_words(stim, 3, 20, 1600, ratio, lambda k: False, lambda k: 100 if k % 80 == 1 else 0,
                lambda k: 100 if k % 80 == 0 else 0)

    stats = write_case(stim, args.dir)
    wanted = {"slips_slot0": (1, 1), "slips_slot1": (0, 0), "slips_slot2": (1, None),
              "slips_slot3": (0, 0)}
    for key, (low, high) in wanted.items():
        if stats[key] < low or (high is not None and stats[key] > high):
            raise SystemExit(f"{key} is {stats[key]}, the scenario needs {low} to {high}")


if __name__ == "__main__":
    main()
