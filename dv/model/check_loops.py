#!/usr/bin/env python3
"""Loop checks of a test, run on the model's loop trace after the test's
streams matched the model bit for bit.

A track is locked at bit k of its preamble when the 16 interpolants ending
at bit k, and every later window up to the sync mark's last bit, have a mean
timing error within 0.05 bit of the cell centre, a loop period within 0.1%
of the true bit period, and a mean preamble sample magnitude within 5% of
PRE_AMP (the lock rule of the timing recovery chapter). Past the preamble
the magnitude is the one of the 16 preamble bits before the last four,
scaled by the change of the total gain. The test lists further checks in
loop_checks.txt: coefficient reads against the model, the tentative
detector's error rate of a detuned equalizer against the right one, and the
lock rule over the data (the equalizer chapter's drift limits).
"""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ber  # noqa: E402
from rftmodel import dumps, regmap  # noqa: E402
from rftmodel.fixed import field  # noqa: E402
from rftmodel.agc import LATENCY as AGC_LATENCY, VGA_LATENCY  # noqa: E402
from rftmodel.itr import LATENCY as ITR_LATENCY  # noqa: E402
from rftmodel.lane import RegisterTiming, run_lane_epochs  # noqa: E402

WINDOW = 16
PHASE_LIMIT = 0.05
FREQUENCY_LIMIT = 0.001
GAIN_LIMIT = 0.05
LOCK_TARGET = 150
REFERENCE_GAP = 4
RATE_LIMIT = 1.3
DRIFT_WINDOW = 256
PRE_AMP_LSB, PRE_AMP_W = 24, 8
SAMPLE_RATE = 1000.0 / 3.0 / 4.0  # MS/s per track


class TruthError(Exception):
    pass


def read_truth(path):
    """truth_t<G>.txt: '# run_frame preamble_len [sync_end]', then '<bit> <cell
    start>'. sync_end is the bit after the sync mark's last bit, and the
    preamble's end when it is not given."""
    if not os.path.exists(path):
        raise TruthError(f"{os.path.basename(path)}: missing")
    with open(path, encoding="ascii") as handle:
        header = handle.readline().split()
        if len(header) not in (3, 4) or header[0] != "#":
            raise TruthError(f"{os.path.basename(path)}:1: expected "
                             f"'# run_frame preamble_len [sync_end]'")
        run_frame, preamble = int(header[1]), int(header[2])
        sync_end = int(header[3]) if len(header) == 4 else preamble
        starts = []
        for number, line in enumerate(handle, 2):
            parts = line.split()
            if len(parts) != 2 or int(parts[0]) != len(starts):
                raise TruthError(f"{os.path.basename(path)}:{number}: expected '<bit> <start>' "
                                 f"for bit {len(starts)}")
            starts.append(float(parts[1]))
    return run_frame, preamble, sync_end, np.array(starts)


def total_gain(gain_state, latency_frames):
    """Gain of the samples at the gain unit's input in a cycle: the fine
    gain times 2^(V/16), with V the code LAT frames earlier, which is the
    code the AFE applied to those samples."""
    def gain_at(cycle):
        fine, _ = gain_state.at(cycle)
        _, vga = gain_state.at(cycle - 4 * latency_frames)
        return fine * 2.0 ** (vga / 16.0)
    return gain_at


def track_lock(strobes, run_frame, preamble, sync_end, starts, pre_amp, gain_at):
    """Lock bit of one track, or None, the per-window errors at the end, the
    number of interpolants measured and every window as (bit, phase,
    frequency, gain, met).

    strobes are (cycle, strobe time in 2^-12 samples, T_f, interpolant). A
    bit of the preamble has the gain error of its sample magnitude against
    PRE_AMP. A later bit, up to the sync mark's last, has the magnitude that
    the 16 preamble bits before the last four had, scaled by the change of
    the total gain since then."""
    periods = np.diff(starts)
    centres = starts[:-1] + 0.5 * periods
    per_bit = {}
    gains = {}
    for cycle, strobe, period, value in strobes:
        time = run_frame + strobe / 4096.0
        k = int(np.argmin(np.abs(centres - time)))
        if k >= sync_end:
            continue
        per_bit[k] = [(time - centres[k]) / periods[k],
                      period / 2.0 ** 21 / periods[k] - 1.0,
                      abs(value) / pre_amp - 1.0]
        gains[k] = gain_at(cycle - ITR_LATENCY - AGC_LATENCY)
    # the reference window stops short of the last preamble bits, whose
    # samples carry the sync mark's intersymbol interference
    reference = [bit for bit in sorted(per_bit)
                 if preamble - REFERENCE_GAP - WINDOW <= bit < preamble - REFERENCE_GAP]
    if reference:
        level = float(np.mean([1.0 + per_bit[bit][2] for bit in reference]))
        base = float(np.mean([gains[bit] for bit in reference]))
        for bit in per_bit:
            if bit >= preamble:
                per_bit[bit][2] = level * gains[bit] / base - 1.0 if base else float("inf")
    bits = sorted(per_bit)
    windows = []
    worst = None
    for index in range(WINDOW - 1, len(bits)):
        window = [per_bit[bit] for bit in bits[index - WINDOW + 1:index + 1]]
        phase = float(np.mean([item[0] for item in window]))
        frequency = abs(window[-1][1])
        gain = float(np.mean([item[2] for item in window]))
        windows.append((bits[index], phase, frequency, gain,
                        abs(phase) <= PHASE_LIMIT and frequency <= FREQUENCY_LIMIT
                        and abs(gain) <= GAIN_LIMIT))
        worst = (phase, frequency, gain)
    lock = None
    for bit, _, _, _, ok in windows:
        if not ok:
            lock = None
        elif lock is None:
            lock = bit
    if not bits or bits[-1] < sync_end - 2 or not reference:
        return None, worst, len(bits), windows
    return lock, worst, len(bits), windows


def late_windows(windows, lock):
    """The windows of a late track up to its lock bit, from a few bits before
    the first window after LOCK_TARGET - WINDOW that misses the rule but at
    most 32, with the parts that each misses."""
    failed = [bit for bit, _, _, _, ok in windows if not ok and bit > LOCK_TARGET - WINDOW]
    if not failed:
        return []
    last = lock if lock is not None else windows[-1][0]
    first = max(failed[0] - 3, last - 31)
    lines = []
    for bit, phase, frequency, gain, ok in windows:
        if bit < first or bit > last:
            continue
        parts = [name for name, miss in (("phase", abs(phase) > PHASE_LIMIT),
                                         ("frequency", frequency > FREQUENCY_LIMIT),
                                         ("gain", abs(gain) > GAIN_LIMIT)) if miss]
        lines.append(f"bit {bit}: phase {phase:+.4f} bit, period {frequency * 100:.4f}%, "
                     f"gain {gain * 100:+.2f}%" + (f", misses {' and '.join(parts)}"
                                                   if parts else ""))
    return lines


def reset_bounds(resets):
    """(first cycle, cycle after the last) of each stretch between resets."""
    bounds = []
    start = None
    for asserted, released in sorted(resets):
        bounds.append((start, asserted))
        start = released
    bounds.append((start, None))
    return bounds


def read_state(path):
    """freq_l<L>.txt or gain_l<L>.txt: (cycle, slot, value) per change."""
    rows = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 3:
                rows.append(tuple(int(part) for part in parts))
    return rows


def state_value(name, value):
    """A model timeline value as the lane's state port shows it."""
    if name == "freq":
        return value
    gain, vga = value
    return gain | (vga << 16)


def read_checks(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="ascii") as handle:
        return [line.split() for line in handle if line.strip()]


def check_reads(testdir, streams_by_lane, tracks_per_lane, fir_taps):
    """Every FIR_COEF read against the model's coefficient at its serving slot."""
    problems = []
    path = os.path.join(testdir, "reads.txt")
    if not os.path.exists(path):
        return 0, ["reads.txt: missing"]
    count = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            cycle, addr, data = line.split()
            cycle, addr, data = int(cycle), int(addr, 16), int(data, 16)
            lane = (addr >> regmap.BLOCK_LSB) & 0xF
            slot = (addr >> regmap.TRACK_LSB) & 0x3
            tap = ((addr & regmap.OFFSET_MASK) - regmap.FIR_COEF_BASE) // 4
            equalizer = streams_by_lane[lane].loops.equalizer
            residue = equalizer.slot_residue[slot]
            serving = cycle + 1 + (residue - cycle - 1) % 4
            used = [coefs for when, coefs in equalizer.trace[slot] if when <= serving]
            expected = used[-1][tap] & 0x3FF
            count += 1
            if data != expected:
                problems.append(f"read of tap {tap} of track {lane * tracks_per_lane + slot} "
                                f"at cycle {cycle}: {data:03x}, model {expected:03x}")
    if not count:
        problems.append("reads.txt: no read was checked")

    # the accesses must meet LMS error words of their own track
    met = {"read": 0, "write": 0}
    writes = []
    for lane, streams in streams_by_lane.items():
        for slot in range(tracks_per_lane):
            for cycle, tap, _ in streams.loops.equalizer.coef_writes(slot):
                writes.append((cycle, lane, slot))
    with open(path, encoding="ascii") as handle:
        reads = [(int(line.split()[0]), int(line.split()[1], 16)) for line in handle]
    accesses = [("write", cycle, lane, slot) for cycle, lane, slot in writes] + \
        [("read", cycle, (addr >> regmap.BLOCK_LSB) & 0xF, (addr >> regmap.TRACK_LSB) & 0x3)
         for cycle, addr in reads]
    for kind, cycle, lane, slot in accesses:
        equalizer = streams_by_lane[lane].loops.equalizer
        serving = cycle + 1 + (equalizer.slot_residue[slot] - cycle - 1) % 4
        if any(word.valid and word.slot == slot and word.cycle == serving
               for word in equalizer.tentative_words):
            met[kind] += 1
    print(f"reads: {met['read']} reads and {met['write']} writes met an LMS error word of "
          f"their track in the serving slot")
    if not met["read"] or not met["write"]:
        problems.append("no coefficient read or write met an LMS error word of its track")
    return count, problems


def tentative_errors(streams, slot, written, start_bit):
    """Wrong tentative decisions of a track from start_bit of its sector on."""
    decided = np.array([word.bit for word in streams.tdet if word.valid and word.slot == slot])
    bits = np.array(written, dtype=int)
    offset, agreement = ber.align(decided, bits, 0)
    if offset is None or agreement < 0.9:
        return None, 0
    compared = decided[offset + start_bit:offset + len(bits)]
    truth = bits[start_bit:start_bit + len(compared)]
    return int(np.count_nonzero(compared != truth)), len(truth)


def track_drift(streams, slot, run_frame, preamble, starts):
    """Mean timing error and amplitude at the equalizer output over the
    data of a sector, in windows of DRIFT_WINDOW bits. The amplitude is the
    least-squares ratio of y to the ideal value s of the tentative
    decisions, 1 where the output matches the target."""
    periods = np.diff(starts)
    centres = starts[:-1] + 0.5 * periods
    timing = {}
    for _, strobe, _, _ in streams.loops.traces[slot].strobes:
        time = run_frame + strobe / 4096.0
        if time >= starts[-1]:
            break
        k = int(np.searchsorted(centres, time))
        k = min(max(k, 1), len(centres) - 1)
        if abs(centres[k - 1] - time) < abs(centres[k] - time):
            k -= 1
        if k >= preamble:
            timing.setdefault((k - preamble) // DRIFT_WINDOW, []).append(
                (time - centres[k]) / periods[k])
    # the tentative words of the data, after the preamble and the sync mark
    words = [word for word in streams.tdet if word.valid and word.slot == slot]
    words = words[preamble + 64:len(starts) - 1]
    phases = [float(np.mean(values)) for _, values in sorted(timing.items())
              if len(values) >= DRIFT_WINDOW // 2]
    # y against the ideal value s of its decisions, so that the mix of
    # large and small words in a window does not count as amplitude
    amplitude = []
    for index in range(0, len(words) - DRIFT_WINDOW, DRIFT_WINDOW):
        chunk = words[index:index + DRIFT_WINDOW]
        energy = sum(word.s * word.s for word in chunk)
        if energy:
            amplitude.append(sum(word.y * word.s for word in chunk) / energy)
    return phases, amplitude


def summary(out, tests):
    """Worst lock bit and the number of late tracks of each named test and of
    each rate, from the tests' lock.json files. A late track locks after
    LOCK_TARGET or never. Fails on a test without a fresh result, on a test
    that failed its own checks and on any late track."""
    missing = []
    failed = []
    by_rate = {}
    for test in tests:
        path = os.path.join(out, test, "lock.json")
        log = os.path.join(out, test, "sim.log")
        # a lock.json older than the simulation is left from an earlier run
        if not os.path.exists(path) or not os.path.exists(log) \
                or os.path.getmtime(path) < os.path.getmtime(log):
            missing.append(test)
            continue
        with open(path, encoding="ascii") as handle:
            result = json.load(handle)
        locks = result.get("tracks", {}) if isinstance(result, dict) else {}
        if not locks or "rate" not in result:
            missing.append(test)
            continue
        rate = result["rate"]
        verdict_path = os.path.join(out, test, "result.json")
        if os.path.exists(verdict_path):
            with open(verdict_path, encoding="ascii") as handle:
                verdict = json.load(handle).get("status")
        else:
            verdict = None
        if verdict != "pass":
            # the sync mark, the streams and the status reads are the test's own checks
            failed.append(test)
        never = sorted(int(track) for track, lock in locks.items() if lock is None)
        late = sorted(int(track) for track, lock in locks.items()
                      if lock is not None and lock > LOCK_TARGET)
        last = max((lock for lock in locks.values() if lock is not None), default=None)
        worst = float("inf") if never else last
        text = f"never locked: tracks {never}" if never else f"worst lock at bit {last}"
        print(f"{test}: {rate} Mb/s, {len(locks)} tracks, {text}, "
              f"{len(never) + len(late)} late")
        entry = by_rate.setdefault(rate, [None, 0, 0, []])
        if entry[0] is None or worst > entry[0]:
            entry[0] = worst
        entry[1] += len(locks)
        entry[2] += len(never) + len(late)
        entry[3].append(test)
    status = 0
    for rate in sorted(by_rate):
        worst, tracks, late, names = by_rate[rate]
        text = "never" if worst == float("inf") else f"bit {worst}"
        verdict = "met" if late == 0 else "missed"
        print(f"lock at {rate} Mb/s: worst track locks at {text} of the preamble, {late} of "
              f"{tracks} tracks late, over {len(names)} tests, target bit {LOCK_TARGET}, "
              f"{verdict}")
        if late:
            status = 1
    for test in missing:
        print(f"LOCK FAILED: {test} measured no lock (test failed or did not run)")
        status = 1
    for test in failed:
        print(f"LOCK FAILED: {test} failed a check of its own (its log names it), for "
              f"example the lock, the sync mark or the streams")
        status = 1
    if not by_rate:
        print("LOCK FAILED: no lock was measured")
        status = 1
    print("lock: " + ("target met at every rate" if status == 0 else "FAILED"))
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", help="test folder with the dumps")
    parser.add_argument("--summary", nargs="+", metavar=("OUT", "TEST"),
                        help="report the worst lock of the named tests in folder OUT")
    args = parser.parse_args()
    if args.summary:
        return summary(args.summary[0], args.summary[1:])
    if not args.dir:
        parser.error("--dir or --summary is needed")

    # the loop trace stands for the design only where the streams match
    check = subprocess.run([sys.executable, os.path.join(os.path.dirname(
        os.path.abspath(__file__)), "check_streams.py"), "--dir", args.dir],
        capture_output=True, text=True, check=False)
    print(check.stdout.strip().splitlines()[-1] if check.stdout.strip() else "no output")
    if check.returncode != 0:
        print(check.stdout)
        print("CHECK FAILED: the streams differ from the model, so no loop check is run")
        return 1

    checks = read_checks(os.path.join(args.dir, "loop_checks.txt"))
    (lanes, tracks_per_lane, fir_taps), writes = dumps.read_regs(
        os.path.join(args.dir, "regs.txt"))
    resets = dumps.read_resets(os.path.join(args.dir, "resets.txt"))
    problems = []
    streams_by_lane = {}
    stretches_by_lane = {}
    for lane in range(lanes):
        adc = dumps.read_adc(os.path.join(args.dir, f"adc_l{lane}.txt"))
        stretches_by_lane[lane] = run_lane_epochs(
            adc, writes, (lanes, tracks_per_lane, fir_taps), lane, resets, RegisterTiming())
        streams_by_lane[lane] = stretches_by_lane[lane][-1]

    # loop state of every track against the model, where the test dumped it,
    # one stretch between resets at a time
    bounds = reset_bounds(resets)
    for lane, stretches in stretches_by_lane.items():
        for name in ("freq", "gain"):
            path = os.path.join(args.dir, f"{name}_l{lane}.txt")
            if not os.path.exists(path):
                continue
            seen = read_state(path)
            last = seen[-1][0] if seen else 0
            compared = 0
            for slot in range(tracks_per_lane):
                expected = []
                have = []
                for index, streams in enumerate(stretches):
                    begin, end = bounds[index] if index < len(bounds) else (None, None)
                    timeline = (streams.loops.freq_state if name == "freq"
                                else streams.loops.gain_state)[slot]
                    part = [(cycle, state_value(name, value))
                            for cycle, value in zip(timeline.cycles, timeline.values)
                            if cycle <= last and (end is None or cycle < end)]
                    got = [(cycle, value) for cycle, this_slot, value in seen
                           if this_slot == slot and (begin is None or cycle >= begin)
                           and (end is None or cycle < end)]
                    # The gain unit's slots run from the first cycle after
                    # reset, before the model's first front-end word, so the
                    # move from zero to the register values is compared by
                    # value only.
                    if name == "gain" and part and got and part[0][1] == got[0][1]:
                        part, got = part[1:], got[1:]
                    expected += part
                    have += got
                compared += len(expected)
                if expected != have:
                    first = next((index for index, pair in enumerate(zip(expected, have))
                                  if pair[0] != pair[1]), min(len(expected), len(have)))
                    problems.append(
                        f"{name} state of lane {lane} slot {slot}: change {first} expected "
                        f"{expected[first] if first < len(expected) else 'none'}, seen "
                        f"{have[first] if first < len(have) else 'none'}")
            print(f"{name} state lane {lane}: {compared} changes compared with the model")

    # lock of every track that has a truth file
    results = {}
    rates_seen = []
    for lane, streams in streams_by_lane.items():
        last_cycle = streams.fe[-1].cycle if streams.fe else 0
        for slot in range(tracks_per_lane):
            gtrack = lane * tracks_per_lane + slot
            path = os.path.join(args.dir, f"truth_t{gtrack}.txt")
            if not os.path.exists(path):
                continue
            try:
                run_frame, preamble, sync_end, starts = read_truth(path)
            except TruthError as error:
                problems.append(str(error))
                continue
            pre_cfg = streams.loops.image(slot).value(regmap.PRE_CFG, last_cycle)
            period = field(streams.loops.image(slot).value(regmap.TRK_BIT_PERIOD, last_cycle),
                           0, 24)
            pre_amp = field(pre_cfg, PRE_AMP_LSB, PRE_AMP_W)
            if pre_amp == 0:
                continue
            latency = field(streams.loops.image(slot).value(regmap.AGC_LOOP, last_cycle),
                            *VGA_LATENCY)
            lock, worst, count, windows = track_lock(
                streams.loops.traces[slot].strobes, run_frame, preamble, sync_end, starts,
                pre_amp, total_gain(streams.loops.gain_state[slot], max(latency, 1)))
            results[gtrack] = lock
            rates_seen.append(round(SAMPLE_RATE * 2 ** 21 / period))
            text = "never" if lock is None else f"bit {lock}"
            print(f"track {gtrack}: lock at {text} of a {preamble}-bit preamble, held to bit "
                  f"{sync_end - 1} ({count} interpolants); at the end phase {worst[0]:+.3f} bit, "
                  f"period {worst[1] * 100:.3f}%, gain {worst[2] * 100:+.1f}%"
                  if worst else f"track {gtrack}: no preamble interpolant")
            if lock is None or lock > LOCK_TARGET:
                for line in late_windows(windows, lock):
                    print(f"track {gtrack} late, window ending at {line}")
    if results:
        with open(os.path.join(args.dir, "lock.json"), "w", encoding="ascii") as handle:
            json.dump({"rate": max(rates_seen), "tracks": {str(track): lock for track, lock
                                                          in results.items()}}, handle)

    names = [words[0] for words in checks]
    if "lock" in names or "acquire" in names:
        limit = LOCK_TARGET if "lock" in names else None
        if not results:
            problems.append("no truth file, no lock was measured")
        for track, lock in sorted(results.items()):
            if lock is None:
                problems.append(f"track {track} never locks on its preamble")
            elif limit is not None and lock > limit:
                problems.append(f"track {track} locks at bit {lock}, after bit {limit}")
        if results and all(lock is not None for lock in results.values()):
            print(f"lock: worst at bit {max(results.values())} over {len(results)} tracks")

    written_cache = {}
    rates = {}
    for words in checks:
        if words[0] == "reads":
            count, found = check_reads(args.dir, streams_by_lane, tracks_per_lane, fir_taps)
            print(f"reads: {count} coefficient reads compared with the model")
            problems.extend(found)
        elif words[0] == "lms_rate":
            gtrack, group, start_bit = (int(value) for value in words[1:4])
            lane, slot = divmod(gtrack, tracks_per_lane)
            if gtrack not in written_cache:
                written_cache[gtrack] = dumps.read_written(
                    os.path.join(args.dir, f"written_t{gtrack}.txt"))
            sector = written_cache[gtrack][min(written_cache[gtrack])]
            errors, compared = tentative_errors(streams_by_lane[lane], slot, sector, start_bit)
            if errors is None:
                problems.append(f"track {gtrack}: sector not found in the tentative decisions")
                continue
            total = rates.setdefault(group, [0, 0])
            total[0] += errors
            total[1] += compared
            print(f"track {gtrack} (group {group}): {errors} wrong tentative decisions in "
                  f"{compared} from bit {start_bit}")
        elif words[0] == "drift":
            gtrack = int(words[1])
            lane, slot = divmod(gtrack, tracks_per_lane)
            run_frame, preamble, _, starts = read_truth(
                os.path.join(args.dir, f"truth_t{gtrack}.txt"))
            phases, amplitude = track_drift(streams_by_lane[lane], slot, run_frame, preamble,
                                            starts)
            if len(phases) < 3 or len(amplitude) < 3:
                problems.append(f"track {gtrack}: too few windows to measure drift")
                continue
            # the lock rule over the data: every window's state, not its
            # change from the first window
            phase_error = max(abs(value) for value in phases)
            gain_error = max(abs(value - 1.0) for value in amplitude)
            moved = max(abs(value / amplitude[0] - 1.0) for value in amplitude)
            print(f"track {gtrack}: over {len(phases)} windows the mean timing error reached "
                  f"{phase_error:.3f} bit and the amplitude at the equalizer output "
                  f"{gain_error * 100:.1f}% off the target (it moved by {moved * 100:.1f}% "
                  f"from the first window)")
            if phase_error > PHASE_LIMIT or gain_error > GAIN_LIMIT:
                problems.append(f"track {gtrack}: out of lock over the data, timing "
                                f"{phase_error:.3f} bit and amplitude "
                                f"{gain_error * 100:.1f}%")
        elif words[0] not in ("lock", "acquire"):
            problems.append(f"loop_checks.txt: unknown check {' '.join(words)}")
    if rates:
        right, detuned = rates.get(0, [0, 0]), rates.get(1, [0, 0])
        if right[1] == 0 or detuned[1] == 0 or right[0] == 0:
            problems.append(f"lms_rate: nothing to compare (right design {right[0]} in "
                            f"{right[1]}, detuned start {detuned[0]} in {detuned[1]})")
        elif detuned[0] / detuned[1] > RATE_LIMIT * right[0] / right[1]:
            problems.append(f"lms_rate: detuned start {detuned[0]} in {detuned[1]} against "
                            f"{right[0]} in {right[1]} of the right design")
        else:
            print(f"lms_rate: detuned start {detuned[0]} in {detuned[1]}, right design "
                  f"{right[0]} in {right[1]}")

    for problem in problems:
        print(f"MISMATCH: {problem}")
    if problems:
        print(f"CHECK FAILED: {len(problems)} problems")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
