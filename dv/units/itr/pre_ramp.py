"""PRE of the itr_ramp test: the tracking loop follows tape-speed ramps on decision-directed errors.

The unit model runs in closed loop with a stand-in for the equalizer and the tentative detector:
the word of interpolant i reaches the unit when interpolant i + 13 leaves it, plus eight cycles, as
in the lane with the reset equalizer (main tap 5 steps back) and TDET_DELAY = 8. Its y is the
interpolant in ADC codes and its s the noiseless readback at the true bit centre, so the decisions
are always right. The words it produces become the stimulus of tb_itr, and the RTL must reproduce
the same closed loop cycle for cycle. The timing error of every interpolant is measured on the
model against the chapter's lock rule and the ramp figure."""

import math

import numpy as np

import itr_unit_model
from itr_stim import ONE, SLOTS, Stimulus, arguments, model_inputs, write_case

SAMPLE_RATE = 250.0 / 3.0
# rate, relative speed change over the ramp, ramp length in bits, tracking gains
SCENES = ((80, 0.03, 4000, (10, 8)), (50, -0.03, 4000, (9, 7)), (20, 0.03, 3000, (8, 6)),
          (80, 0.0, 4000, (10, 8)))
LEAD_BITS = 300
DETECTOR_STEPS = 13
DETECTOR_CYCLES = 8
LOCK_PHASE = 0.05
RAMP_WINDOW = 256


def bit_edges(rng, bits, period, change, ramp_bits, start):
    """Start times of the bit cells under a linear speed ramp after LEAD_BITS bits."""
    speed = np.ones(bits)
    ramp = np.clip((np.arange(bits) - LEAD_BITS) / ramp_bits, 0.0, 1.0)
    speed += change * ramp
    widths = period / speed
    return start + np.concatenate(([0.0], np.cumsum(widths)))


def readback(rng, frames, edges, level, pw50_bits, period, noise=3.0):
    bits = rng.integers(0, 2, len(edges) - 1) * 2 - 1
    changes = np.flatnonzero(np.diff(bits)) + 1
    times_of_change = edges[changes]
    heights = (bits[changes] - bits[changes - 1]) / 2.0
    width = pw50_bits * period / 2.0

    def at(times):
        out = np.full(len(times), (bits[0] + bits[-1]) / 2.0)
        for first in range(0, len(times_of_change), 256):
            edge = times_of_change[first:first + 256]
            height = heights[first:first + 256]
            out += (height[None, :] * (2 / math.pi) *
                    np.arctan((times[:, None] - edge[None, :]) / width)).sum(axis=1)
        return out * level

    samples = at(np.arange(frames, dtype=float)) + rng.normal(0, noise, frames)
    centres = (edges[:-1] + edges[1:]) / 2
    return np.clip(np.round(samples), -512, 511).astype(int), centres, at(centres), at


def slope(rng, period=1.0, bits=4000, tau=0.1):
    """Mean Mueller-Muller error per bit of timing error on this channel, with perfect decisions."""
    edges = bit_edges(rng, bits, period, 0.0, bits, 0.0)
    _, centres, ideal, level_at = readback(rng, 8, edges, 150.0, 1.6, period, noise=0.0)
    ideal = ideal[100:-100] / 2.0
    late = level_at(centres[100:-100] + tau * period) / 2.0
    z = late[1:] * ideal[:-1] - late[:-1] * ideal[1:]
    return -z.mean() / tau


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    frames = 14000
    stim = Stimulus(frames * SLOTS, rng)
    truth = {}
    for slot, (rate, change, ramp_bits, (kp, ki)) in enumerate(SCENES):
        nominal = round(ONE * SAMPLE_RATE / rate)
        period = nominal / ONE
        # the first bit centre lies between samples 1 and 2, where the first strobe falls
        start = float(rng.uniform(1.2, 1.9)) - period / 2
        bits = int(frames / period * 1.05) + 8
        edges = bit_edges(rng, bits, period, change, ramp_bits, start)
        samples, centres, ideal, _ = readback(rng, frames - 1, edges, 150.0, 1.6, period)
        stim.set_period(slot, nominal)
        stim.set_start(slot, int((centres[0] - 1) * 65536))
        stim.ctrl[slot, :] &= ~(1 << 2)
        stim.enable(slot, 1)
        stim.play(slot, samples, first=1)
        stim.set_loop(slot, 1 | kp << 20 | ki << 25)
        stim.set_slip(slot, 8 | 66 << 16)
        truth[slot] = (centres + 1, ideal / 2.0, rate, change)

    # closed loop of the model with the detector stand-in
    model_inputs(stim)
    unit = itr_unit_model.Unit(stim, SLOTS)
    leaving = {slot: [] for slot in range(SLOTS)}
    for cycle in range(stim.cycles):
        unit.step(cycle)
        result = unit.out.get(cycle)
        if result is None or result["word"] is None:
            continue
        slot = result["slot"]
        value, flags = result["word"]
        leaving[slot].append((cycle, value, flags, result["time"]))
        index = len(leaving[slot]) - 1 - DETECTOR_STEPS
        when = cycle + DETECTOR_CYCLES
        if index < 0 or when >= stim.cycles:
            continue
        _, old_value, old_flags, old_time = leaving[slot][index]
        centres, ideal, _, _ = truth[slot]
        nearest = int(np.clip(np.searchsorted(centres, old_time), 1, len(centres) - 1))
        if abs(centres[nearest - 1] - old_time) < abs(centres[nearest] - old_time):
            nearest -= 1
        stim.tdet_valid[when] = 1
        stim.tdet_track[when] = slot
        stim.tdet_y[when] = max(-128, min(127, (old_value + 1) >> 1))
        stim.tdet_s[when] = max(-512, min(511, int(round(ideal[nearest]))))
        stim.tdet_flags[when] = old_flags & 2

    stats = write_case(stim, args.dir, require=("loop_frames",))

    failures = []
    for slot in range(SLOTS):
        centres, _, rate, change = truth[slot]
        errors = []
        for cycle, _, _, time in leaving[slot]:
            nearest = int(np.clip(np.searchsorted(centres, time), 1, len(centres) - 1))
            if abs(centres[nearest - 1] - time) < abs(centres[nearest] - time):
                nearest -= 1
            width = centres[min(nearest + 1, len(centres) - 1)] - centres[nearest]
            errors.append((nearest, (time - centres[nearest]) / width))
        settled = [e for b, e in errors if b >= LEAD_BITS // 2]
        short = [abs(sum(settled[k:k + 16]) / 16) for k in range(len(settled) - 15)]
        long = [abs(sum(settled[k:k + RAMP_WINDOW]) / RAMP_WINDOW)
                for k in range(0, len(settled) - RAMP_WINDOW + 1, 16)]
        worst = max(long) if long else None
        slips = stats[f"slips_slot{slot}"]
        print(f"slot {slot}: {rate} Mb/s, speed change {change:+.0%}, {len(settled)} bits measured, "
              f"worst {RAMP_WINDOW}-bit mean timing error {worst:.3f} bit, worst 16-bit mean "
              f"{max(short):.3f} bit, {slips} slips")
        if worst is None or worst > LOCK_PHASE or slips:
            failures.append(f"slot {slot} does not follow the ramp (worst {worst}, slips {slips})")
    print(f"Mueller-Muller slope of the channel: z = {slope(rng):.0f} per bit of timing error")
    if failures:
        raise SystemExit("; ".join(failures))


if __name__ == "__main__":
    main()
