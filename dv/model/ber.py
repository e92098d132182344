#!/usr/bin/env python3
"""Bit error rate of the detector against the floating-point model."""

import argparse
import concurrent.futures
import glob
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rftmodel import dumps, floatdet, regmap, stat  # noqa: E402
from rftmodel.fixed import field, sfield  # noqa: E402

RATIO_LIMIT = 1.3
TRACKS_NEEDED = 4
BITS_NEEDED = 500000
GOAL_BER = 1e-3
ALIGN_BITS = 4096
TRAIN_PERIOD = 127
RELIABILITIES = 16
# a reliability bin is judged when it holds this many counted bits
BIN_BITS = 2000


def align(decided, sector, start):
    """Offset in decided at which sector's bits match best, searched from start.

    Returns (offset, agreement) with agreement the fraction of equal bits.
    """
    tail = 2.0 * decided[start:] - 1.0
    probe = 2.0 * np.asarray(sector, dtype=float) - 1.0
    if len(tail) < len(probe):
        return None, 0.0
    size = 1 << int(np.ceil(np.log2(len(tail) + len(probe))))
    score = np.fft.irfft(np.fft.rfft(tail, size) * np.conj(np.fft.rfft(probe, size)), size)
    score = score[:len(tail) - len(probe) + 1]
    best = int(np.argmax(score))
    return start + best, (score[best] / len(probe) + 1.0) / 2.0


def track_target(replay, lane, slot):
    value = replay.track(lane, slot).value(regmap.DET_TARGET, 1 << 62)
    return tuple(float(sfield(value, 8 * index, 8)) for index in range(3))


def sector_runs(decided, written, settle):
    """Aligned (begin, end, bits) of every written sector in the decision stream."""
    runs = []
    start = 0
    for sector in sorted(written):
        bits = np.array(written[sector], dtype=int)
        if len(decided) - start < ALIGN_BITS and runs:
            # a run cut short: the later sectors were never read
            print(f"sector {sector} and later not reached, {len(runs)} sectors measured")
            break
        offset, agreement = align(decided, bits[:ALIGN_BITS], start)
        if offset is None or agreement < 0.9:
            raise ValueError(f"sector {sector} not found in the decisions "
                             f"(best agreement {agreement:.3f})")
        # the run may end before the last bits of its last sector are decided
        length = min(len(bits), len(decided) - offset)
        runs.append((offset + settle, offset + length, bits[settle:length]))
        start = offset + length
    return runs


def load_replay(testdir):
    (lanes, tracks_per_lane, fir_taps), writes = dumps.read_regs(
        os.path.join(testdir, "regs.txt"))
    return regmap.RegisterReplay(lanes, tracks_per_lane, fir_taps, writes)


def training_sequence(length):
    """The training burst, x^7 + x^6 + 1 from all ones, out = lfsr[6]."""
    lfsr = 0x7F
    out = []
    for _ in range(length):
        out.append((lfsr >> 6) & 1)
        lfsr = ((lfsr << 1) & 0x7F) | (((lfsr >> 6) ^ (lfsr >> 5)) & 1)
    return np.array(out, dtype=int)


def training_mask(count, runs, written_bits, train_len):
    """Decisions that lie in a training burst, and their known bits."""
    mask = np.zeros(count, dtype=bool)
    known = np.zeros(count, dtype=int)
    if train_len == 0:
        return mask, known
    burst = training_sequence(train_len)
    probe = burst[:TRAIN_PERIOD]
    for (begin, _, _, settle), bits in zip(runs, written_bits):
        head = np.asarray(bits[:ALIGN_BITS], dtype=int)
        for index in range(len(head) - len(probe) + 1):
            if np.array_equal(head[index:index + len(probe)], probe):
                first = begin - settle + index
                stop = min(count, first + train_len)
                mask[first:stop] = True
                known[first:stop] = burst[:stop - first]
                break
    return mask, known


def measure_track(testdir, replay, lane, slot, gtrack, train_bits, settle):
    rows = [row for row in dumps.read_dec(os.path.join(testdir, f"dec_l{lane}.txt"))
            if row[1] == slot]
    written = dumps.read_written(os.path.join(testdir, f"written_t{gtrack}.txt"))
    cycles = np.array([row[0] for row in rows], dtype=np.int64)
    decided = np.array([row[2] for row in rows], dtype=int)
    y = np.array([row[4] for row in rows], dtype=float)
    flags = np.array([row[5] for row in rows], dtype=int)
    runs = sector_runs(decided, written, settle)
    target = track_target(replay, lane, slot)

    truth = np.concatenate([bits for _, _, bits in runs])
    index = np.concatenate([np.arange(begin, end) for begin, end, _ in runs])
    if len(truth) <= train_bits:
        raise ValueError(f"only {len(truth)} aligned bits, {train_bits} needed for training")
    stats = floatdet.train_statistics(y[index[:train_bits]], truth[:train_bits], target)
    batch = floatdet.detect(y, target, stats)
    euclid = floatdet.detect(y, target, euclid=True)
    scored = slice(train_bits, None)
    rel = np.array([row[3] for row in rows], dtype=int)
    wrong = decided[index][scored] != truth[scored]
    counted = rel[index][scored]
    result = {
        "bits": len(truth) - train_bits,
        "rtl": int(np.count_nonzero(wrong)),
        "rel_bits": np.bincount(counted, minlength=RELIABILITIES)[:RELIABILITIES],
        "rel_errors": np.bincount(counted[wrong], minlength=RELIABILITIES)[:RELIABILITIES],
        "batch": int(np.count_nonzero(batch[index][scored] != truth[scored])),
        "euclid": int(np.count_nonzero(euclid[index][scored] != truth[scored])),
        "engine": False,
    }

    # the floating-point engine, adapting on the batch detector's decisions
    # and on the known bits of the training bursts, with its solves at the
    # engine's solve points
    track = replay.track(lane, slot)
    config = stat.stat_config(track.value(regmap.STAT_CFG, 1 << 62))
    if config["ctx_en"]:
        train_len = field(track.value(regmap.SECTOR_CFG, 1 << 62), 16, 12)
        sectors = [np.array(written[sector], dtype=int) for sector in sorted(written)]
        starts_of = [(begin, end, bits, settle) for begin, end, bits in runs]
        mask, known = training_mask(len(decided), starts_of, sectors, train_len)
        engine = stat.engine_run(track, slot, cycles, batch, y, flags, mask, known)
        det_cfg = track.value(regmap.DET_CFG, 1 << 62)
        initial = [stat.euclid_entry(det_cfg, tuple(int(t) for t in target), c)
                   for c in range(stat.NUM_CONTEXTS)]
        metrics = stat.timed_metrics(y, stat.input_cycles_of(cycles), stat.run_starts(cycles),
                                     engine.writes, initial)
        model = floatdet.viterbi(metrics)
        result["model"] = int(np.count_nonzero(model[index][scored] != truth[scored]))
        result["engine"] = True
    else:
        result["model"] = result["batch"]
    return result


def reliability_report(bits, errors, min_bits=BIN_BITS):
    """Rate of every reliability value and the check that it falls as the
    reliability rises. Returns (lines, failures).

    A bin with fewer than min_bits bits is reported and not judged. Between
    two judged bins, a rise of the rate by more than two standard errors
    fails, and so does a highest judged bin whose rate is not below the
    lowest one's.
    """
    lines, failures = [], []
    judged = []
    for value in range(RELIABILITIES):
        count, wrong = int(bits[value]), int(errors[value])
        if count < min_bits:
            lines.append(f"  rel {value:2d}: {count:8d} bits {wrong:6d} errors  too few bits to judge")
            continue
        rate = wrong / count
        judged.append((value, count, rate))
        lines.append(f"  rel {value:2d}: {count:8d} bits {wrong:6d} errors  {rate:.3e}")
    if len(judged) < 2:
        failures.append(f"{len(judged)} reliability values hold {min_bits} bits or more, "
                        "so the fall of the rate cannot be judged")
        return lines, failures
    for (low, low_bits, low_rate), (high, high_bits, high_rate) in zip(judged, judged[1:]):
        spread = np.sqrt(low_rate * (1 - low_rate) / low_bits + high_rate * (1 - high_rate) / high_bits)
        if high_rate > low_rate + 2.0 * spread:
            failures.append(f"error rate rises from {low_rate:.3e} at reliability {low} to "
                            f"{high_rate:.3e} at {high}")
    if judged[-1][2] >= judged[0][2]:
        failures.append(f"error rate at reliability {judged[-1][0]} ({judged[-1][2]:.3e}) is not "
                        f"below that at {judged[0][0]} ({judged[0][2]:.3e})")
    return lines, failures


def calibrated_setting(testdir):
    """Jitter of the run from ber_plan.txt, or None."""
    path = os.path.join(testdir, "ber_plan.txt")
    if not os.path.exists(path):
        return None
    with open(path, encoding="ascii") as handle:
        words = handle.read().split()
    return float(words[1]) if len(words) > 1 else None


def planned_bits(testdir, train_bits):
    """Bits a run must count: the target's 500,000, or what a shorter run in
    make test planned, which is then reported as short."""
    path = os.path.join(testdir, "ber_plan.txt")
    if not os.path.exists(path):
        return BITS_NEEDED
    with open(path, encoding="ascii") as handle:
        planned = int(handle.read().split()[0])
    if planned >= BITS_NEEDED:
        return BITS_NEEDED
    needed = int(0.9 * planned) - train_bits
    print(f"short run: {planned} bits written per track, {needed} counted at least; "
          f"the target needs {BITS_NEEDED} (make ber)")
    return needed


def measure_job(job):
    """measure_track of one (folder, global track), for a process pool.
    Returns (result, error message)."""
    folder, gtrack, train_bits, settle = job
    try:
        replay = load_replay(folder)
        lane, slot = divmod(gtrack, replay.tracks_per_lane)
        return measure_track(folder, replay, lane, slot, gtrack, train_bits, settle), None
    except (dumps.DumpError, ValueError) as error:
        return None, str(error)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder with the dumps")
    parser.add_argument("--euclid-dir", help="same plant run with EUCLID set")
    parser.add_argument("--min-bits", type=int,
                        help=f"bits counted per track, {BITS_NEEDED} unless the test "
                             "planned a shorter run in ber_plan.txt")
    parser.add_argument("--min-tracks", type=int, default=TRACKS_NEEDED)
    parser.add_argument("--train-bits", type=int, default=20000)
    parser.add_argument("--settle", type=int, default=64,
                        help="bits at each sector start left out of the count")
    parser.add_argument("--goal", type=float, default=GOAL_BER)
    parser.add_argument("--goal-band", type=float, default=2.0,
                        help="the model's rate must lie within goal/band and goal*band")
    parser.add_argument("--setting", help="calibrated setting file, which the run must have used")
    parser.add_argument("--reliability", action="store_true",
                        help="report the rate per reliability value and check that it falls")
    parser.add_argument("--jobs", type=int, default=1, help="tracks measured at once")
    parser.add_argument("--gain", action="store_true",
                        help="the data-dependent rate must be below the Euclidean one, in the "
                             "model and, with --euclid-dir, in the design")
    args = parser.parse_args()

    failures = []
    if args.min_bits is None:
        args.min_bits = planned_bits(args.dir, args.train_bits)
    try:
        replay = load_replay(args.dir)
        if args.euclid_dir:
            load_replay(args.euclid_dir)
    except dumps.DumpError as error:
        print(f"BER FAILED: {error}")
        return 1
    names = glob.glob(os.path.join(args.dir, "written_t*.txt"))
    gtracks = sorted(int(re.search(r"written_t(\d+)\.txt$", name).group(1)) for name in names)
    if len(gtracks) < args.min_tracks:
        failures.append(f"{len(gtracks)} tracks written, {args.min_tracks} needed")

    if args.setting:
        with open(args.setting, encoding="ascii") as handle:
            wanted = float(handle.read().split()[0])
        used = [calibrated_setting(folder) for folder in (args.dir, args.euclid_dir) if folder]
        print(f"plant setting: jitter {wanted:.4f} bits rms from {os.path.basename(args.setting)}")
        if any(value is None or abs(value - wanted) > 5e-5 for value in used):
            failures.append(f"the runs used jitter {used}, the calibration found {wanted:.4f}")

    jobs = [(folder, gtrack, args.train_bits, args.settle)
            for folder in (args.dir, args.euclid_dir) if folder for gtrack in gtracks]
    if args.jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
            measured = dict(zip(jobs, pool.map(measure_job, jobs)))
    else:
        measured = {job: measure_job(job) for job in jobs}

    results = {}
    print(f"{'track':>5} {'bits':>8} {'rtl':>10} {'model':>10} {'ratio':>6} {'batch':>10} "
          f"{'euclid':>10} {'gain':>6}")
    for gtrack in gtracks:
        result, error = measured[(args.dir, gtrack, args.train_bits, args.settle)]
        if error is not None:
            failures.append(f"track {gtrack}: {error}")
            continue
        results[gtrack] = result
        bits = result["bits"]
        rtl, model, batch, euclid = (result[key] / bits
                                     for key in ("rtl", "model", "batch", "euclid"))
        ratio = rtl / model if model else float("inf")
        float_gain = euclid / model if model else float("inf")
        print(f"{gtrack:5d} {bits:8d} {rtl:10.3e} {model:10.3e} {ratio:6.2f} {batch:10.3e} "
              f"{euclid:10.3e} {float_gain:6.2f}")
        if bits < args.min_bits:
            failures.append(f"track {gtrack}: {bits} bits counted, {args.min_bits} needed")
        if not args.goal / args.goal_band <= model <= args.goal * args.goal_band:
            failures.append(f"track {gtrack}: model rate {model:.3e} is not at the "
                            f"{args.goal:.0e} setting")
        if model == 0 or ratio > RATIO_LIMIT:
            failures.append(f"track {gtrack}: rate ratio {ratio:.2f} above {RATIO_LIMIT}")

    # the float detectors on the same samples: learned contexts against the
    # Euclidean metric
    if results:
        model_errors = sum(result["model"] for result in results.values())
        euclid_errors = sum(result["euclid"] for result in results.values())
        counted = sum(result["bits"] for result in results.values())
        gain = euclid_errors / model_errors if model_errors else float("inf")
        print(f"model: data-dependent {model_errors / counted:.3e}, Euclidean "
              f"{euclid_errors / counted:.3e}, gain {gain:.2f} over {counted} bits")
        if args.gain and gain <= 1.0:
            failures.append(f"model: the data-dependent rate is not below the Euclidean rate "
                            f"(gain {gain:.2f})")

    if args.euclid_dir:
        euclid_rtl = 0
        euclid_bits = 0
        for gtrack in gtracks:
            result, error = measured[(args.euclid_dir, gtrack, args.train_bits, args.settle)]
            if error is not None:
                failures.append(f"Euclidean run, track {gtrack}: {error}")
                continue
            euclid_rtl += result["rtl"]
            euclid_bits += result["bits"]
            rate = result["rtl"] / result["bits"]
            line = f"{gtrack:5d} Euclidean mode: rtl {rate:.3e} over {result['bits']} bits"
            if gtrack in results and results[gtrack]["rtl"]:
                own = results[gtrack]
                line += f", design gain {rate / (own['rtl'] / own['bits']):.2f}"
            print(line)
        rtl_errors = sum(result["rtl"] for result in results.values())
        rtl_bits = sum(result["bits"] for result in results.values())
        if euclid_bits and rtl_bits:
            gain = (euclid_rtl / euclid_bits) / (rtl_errors / rtl_bits) if rtl_errors else float("inf")
            print(f"design: data-dependent {rtl_errors / rtl_bits:.3e}, Euclidean mode "
                  f"{euclid_rtl / euclid_bits:.3e}, gain {gain:.2f}")
            if args.gain and gain <= 1.0:
                failures.append(f"design: the data-dependent rate is not below the Euclidean "
                                f"mode's (gain {gain:.2f})")

    if args.reliability and results:
        bits = sum(result["rel_bits"] for result in results.values())
        errors = sum(result["rel_errors"] for result in results.values())
        lines, problems = reliability_report(bits, errors)
        print("design: error rate per reliability value of the detector's decisions")
        for line in lines:
            print(line)
        failures += [f"reliability: {problem}" for problem in problems]

    for failure in failures:
        print(f"BER FAILED: {failure}")
    if not results:
        print("BER FAILED: no track measured")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
