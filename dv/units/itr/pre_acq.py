"""PRE of the itr_acq tests: preamble qualifier and timing loop together on a 256-bit preamble at
20, 50 and 80 Mb/s with up to 1% frequency offset, compared cycle by cycle with the models, the
lock bit of every track measured on the model against the 150-bit target, and the preamble mark
checked on the fifth bit after the preamble. Odd seeds take scene 1, even seeds scene 2, seeds
from 40 on scene 3, where two tracks read random data only and one starts with a dropout over the
preamble's first bits, and seeds from 50 on scene 4, where DET_BLOCKS is 0 and every preamble
follows 40 to 86 bits of silence, so that a search block straddles its start. Every scene also
sets tone search windows (PRE_SEARCH): a window closes after exactly 16 * WINDOW interpolants of
the search, and scene 3 disables a silent track for a while. The zero-gain start error is printed
as a figure, and scene 4 also checks it against ZERO_GAIN_LIMIT; the gain loop that removes it is
not part of this testbench."""

import argparse

import numpy as np

from acq_stim import (GAINS, SAMPLE_RATE, AcqStimulus, itr_loop, lock_figures, pre_cfg, readback,
                      write_acq_case)
from itr_stim import FLAG_PRE, ONE, SLOTS

SCENES = {
    1: ((20, 1.01), (50, 0.99), (80, 1.01), (80, 0.99)),
    2: ((20, 0.99), (50, 1.01), (80, 1.0), (50, 1.0)),
    3: ((50, 1.0), (80, 1.01), (20, 0.99), (80, 1.0)),
    4: ((50, 0.99), (80, 1.01), (50, 1.01), (80, 0.99)),
}
# tracks that read random data and no preamble, which must never find a tone
NO_PREAMBLE = {3: (0, 3)}
# Tracks whose VGA code changes while the qualifier searches, with the frame
# of the change, and tracks whose preamble starts under a dropout, with its
# length in bits. The mark must be exact on both, and the second cannot meet
# the lock target.
VGA_STEP = {2: {3: 25}}
DROPOUT = {3: {1: 48}}
# PRE_SEARCH.WINDOW per slot, and a silent track disabled between two frames
WINDOWS = (1, 3, 0, 2)
# Scene 4: DET_BLOCKS 0 and silence of 40 to 86 bits before the preamble. A
# zero-gain start from a block that holds silence and the tone's first
# transition comes out more than 25% high, often several times. Whole blocks
# of tone gave -1.9% to +8.6%, and one interpolant of silence in the block
# adds up to about 7%.
SILENT_SCENE = 4
SILENCE_BITS = (40, 86)
ZERO_GAIN_LIMIT = 0.2
DISABLED = {3: {3: (1000, 1100)}}
BLOCK = 16
MARK_BIT = 4
LOCK_TARGET = 150
PRE_LEN = 256
PRE_AMP = 128
ACQ_LEN = 24


def main(tracks_per_lane=SLOTS):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.seed >= 50:
        scene = SILENT_SCENE
    elif args.seed >= 40:
        scene = 3
    else:
        scene = 1 if args.seed % 2 else 2
    silent = NO_PREAMBLE.get(scene, ())
    rng = np.random.default_rng(args.seed)
    frames = 2400
    stim = AcqStimulus(frames * SLOTS, rng, tracks_per_lane)
    amplitudes = {}
    for slot, (rate, speed) in enumerate(SCENES[scene]):
        nominal = round(ONE * SAMPLE_RATE / rate)
        real = nominal / speed / ONE
        stim.set_period(slot, nominal)
        stim.set_start(slot, int(rng.integers(0, 1 << 16)))
        stim.ctrl[slot, :] &= ~(1 << 2)
        stim.enable(slot, 2)
        stim.set_loop(slot, itr_loop(*GAINS[rate]))
        stim.set_slip(slot, 6 | 66 << 16)
        det_blocks = 0 if scene == SILENT_SCENE else 1
        stim.pre_cfg[slot, :] = pre_cfg(PRE_LEN, det_blocks, ACQ_LEN, PRE_AMP)
        stim.pre_search[slot, :] = WINDOWS[slot]
        amplitude = float(rng.uniform(110, 150))
        amplitudes[slot] = amplitude
        start = float(rng.uniform(4, 12))
        length = 0 if slot in silent else PRE_LEN
        dropout = DROPOUT.get(scene, {}).get(slot, 0)
        silence = scene == SILENT_SCENE
        bits_before = int(rng.integers(SILENCE_BITS[0], SILENCE_BITS[1] + 1)) if silence else 40
        samples, centre = readback(rng, frames - 2, real, start, bits_before, length, amplitude,
                                   dropout=dropout, silence=silence)
        stim.play(slot, samples, first=2)
        stim.scenes[slot] = {"period": real, "centre": centre + 2, "length": length,
                             "rate": rate, "speed": speed, "dropout": dropout,
                             "silence": bits_before if silence else 0}
        stim.random_flags(slot, 0.0005)

    stepped = {slot: frame for slot, frame in VGA_STEP.get(scene, {}).items()
               if slot < tracks_per_lane}
    for slot, frame in stepped.items():
        stim.gain_state[slot, frame * SLOTS:] -= 1 << 16
    disabled = {slot: frames for slot, frames in DISABLED.get(scene, {}).items()
                if slot < tracks_per_lane}
    for slot, (first, last) in disabled.items():
        stim.enable(slot, first, last, on=False)

    stats, expect, words = write_acq_case(stim, args.dir)
    for slot in range(SLOTS):
        stim.scenes[slot]["freq"] = lambda cycle, slot=slot: expect[cycle]["freq"][slot]
        stim.scenes[slot]["tracking"] = (
            lambda cycle, slot=slot: bool(expect[cycle]["pqual"]["lock"] >> slot & 1))
    figures = lock_figures(stim, words)

    failures = []
    for slot in range(tracks_per_lane):
        scene = stim.scenes[slot]
        gains = [expect[c]["pqual"]["gain"][slot] for c in range(stim.cycles)
                 if expect[c] is not None and (expect[c]["pqual"]["gain_load"] >> slot) & 1]
        if slot in silent:
            print(f"slot {slot}: {scene['rate']} Mb/s, random data only, {len(gains)} tone detections")
            if gains:
                failures.append(f"slot {slot} found a tone in random data")
            continue
        gain_error = (amplitudes[slot] * gains[0] / 256 / PRE_AMP - 1) if gains else None
        lock = figures[slot]
        gain_text = f"{gain_error:+.3f}" if gain_error is not None else "none"
        print(f"slot {slot}: {scene['rate']} Mb/s, speed {scene['speed']:.2f}, timing lock at "
              f"preamble bit {lock}, zero-gain start error {gain_text}")
        if scene["dropout"]:
            print(f"slot {slot}: dropout over the first {scene['dropout']} preamble bits, "
                  f"no lock target")
        elif lock is None or lock > LOCK_TARGET:
            failures.append(f"slot {slot} locks at {lock}, target {LOCK_TARGET}")
        if gain_error is None:
            failures.append(f"slot {slot} has no zero-gain start")
        elif scene["silence"] and abs(gain_error) > ZERO_GAIN_LIMIT:
            failures.append(f"slot {slot}: zero-gain start error {gain_error:+.3f} after "
                            f"{scene['silence']} bits of silence, limit {ZERO_GAIN_LIMIT}")
    for key in ("pre_flags", "steps", "gain_loads", "terr_words", "lock_cycles"):
        if stats[key] == 0:
            failures.append(f"the scenario produced no {key}")
    for slot in range(tracks_per_lane):
        if slot in silent:
            continue
        scene = stim.scenes[slot]
        marked = [round((time - scene["centre"]) / scene["period"])
                  for _, _, flags, time in words.get(slot, []) if flags & FLAG_PRE]
        print(f"slot {slot}: FLAG_PRE on preamble bit {marked}, expected "
              f"{scene['length'] + MARK_BIT}"
              + (" after a VGA step in the search" if slot in stepped else ""))
        if marked != [scene["length"] + MARK_BIT]:
            failures.append(f"slot {slot}: FLAG_PRE on bits {marked}, expected "
                            f"{scene['length'] + MARK_BIT}")
    expected_marks = sum(1 for slot in range(tracks_per_lane) if slot not in silent)
    if stats["pre_flags"] != expected_marks:
        failures.append(f"{stats['pre_flags']} preamble marks, one per track with a preamble expected")
    failures += window_failures(stim, expect, words, tracks_per_lane, disabled)
    if failures:
        raise SystemExit("; ".join(failures))


def window_failures(stim, expect, words, tracks_per_lane, disabled):
    """A window closes after exactly 16 * WINDOW interpolants of the search, counted from the
    arming or from the last close, and never while the track is disabled. TONE_MISS is up from
    the first close to the detection."""
    failures = []
    for slot in range(tracks_per_lane):
        window = WINDOWS[slot]
        misses = [c for c in range(stim.cycles)
                  if expect[c] is not None and expect[c]["pqual"]["miss"] >> slot & 1]
        detects = [c for c in range(stim.cycles)
                   if expect[c] is not None and expect[c]["pqual"]["step"][0] >> slot & 1]
        off = [stim.cycle(slot, f) for f in disabled.get(slot, ())]
        arms = [stim.cycle(slot, 2)] + ([off[1]] if off else [])
        stops = (detects[:1] + ([off[0]] if off else [])) or [stim.cycles]
        times = [c for c, *_ in words.get(slot, [])]
        expected = []
        for arm in arms:
            stop = min([s for s in stops if s > arm] + [stim.cycles])
            inside = [c for c in times if arm <= c < stop - 4]
            if window:
                expected += [inside[k] + 4 for k in range(BLOCK * window - 1, len(inside),
                                                          BLOCK * window)]
        expected = [c for c in expected if c < stim.cycles]
        levels = [expect[c]["pqual"]["tone_miss"] >> slot & 1 for c in range(stim.cycles)
                  if expect[c] is not None]
        print(f"slot {slot}: WINDOW {window}, {len(misses)} tone misses, TONE_MISS at the end "
              f"{levels[-1]}")
        if misses != expected:
            failures.append(f"slot {slot}: tone misses at {misses[:6]}, expected {expected[:6]}")
        if detects and levels[-1]:
            failures.append(f"slot {slot}: TONE_MISS still up after the tone was found")
        if misses and not detects and not levels[-1]:
            failures.append(f"slot {slot}: TONE_MISS down without a tone")
    return failures


if __name__ == "__main__":
    main()
