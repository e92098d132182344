#!/usr/bin/env python3
"""Compare the lane streams that a test dumped with the reference model."""

import argparse
import os
import sys
from collections import Counter

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rftmodel import dumps, frm, out, regmap, wfmt  # noqa: E402
from rftmodel.lane import RegisterTiming, run_lane_epochs  # noqa: E402

STREAMS = ("fe", "itr", "eq", "tdet", "bmu", "dec", "ppp")
SHOWN = 5


def expected_rows(stretches, name, last_cycle):
    """Model words of one stream as dump rows, up to the last dumped cycle."""
    if isinstance(stretches, list):
        rows = []
        for streams in stretches:
            rows.extend(expected_rows(streams, name, last_cycle))
        return rows
    streams = stretches
    if name == "bmu":
        rows = [(cycle, slot, list(metrics)) for cycle, slot, metrics in streams.bmu]
    elif name == "dec":
        rows = [(word.cycle, word.slot, *word.value, word.flags)
                for word in streams.sova if word.valid]
    elif name == "tdet":
        rows = [(word.cycle, word.slot, word.bit, word.y, word.s, word.flags)
                for word in streams.tdet if word.valid]
    elif name == "ppp":
        rows = sorted((cycle, slot, word.bit, word.rel, word.flags, word.bitpos, word.row,
                       word.seg_flags, word.parity)
                      for slot, words in (streams.ppp or {}).items() for cycle, word in words)
    else:
        words = {"fe": streams.fe, "itr": streams.itr, "eq": streams.eq}[name]
        rows = [(word.cycle, word.slot, word.value, word.flags) for word in words if word.valid]
    return [row for row in rows if row[0] <= last_cycle]


EVT_SLIP = 4


def expected_events(stretches, last_cycle):
    """Events of the front end, timing recovery and framing as dump rows."""
    rows = []
    for streams in stretches:
        for word in streams.fe:
            if word.valid:
                rows.extend((word.cycle, "fe", word.slot, code) for code in word.events)
        rows.extend((cycle, "itr", slot, EVT_SLIP) for cycle, slot in streams.itr_slips)
        for slot, events in streams.frm_events.items():
            rows.extend((cycle, "frm", slot, code) for cycle, code in events)
        for slot, events in (streams.ppp_events or {}).items():
            rows.extend((cycle, "ppp", slot, code) for cycle, code in events)
    return sorted(row for row in rows if row[0] <= last_cycle)


def compare_events(lane, expected, seen):
    """Returns (events compared, list of mismatch texts)."""
    want = Counter(expected)
    have = Counter(seen)
    problems = []
    missing = sorted((want - have).elements())
    extra = sorted((have - want).elements())
    for row in missing[:SHOWN]:
        problems.append(f"events lane {lane}: expected {row[1]} event {row[3]} of track "
                        f"{row[2]} in cycle {row[0]}, not seen")
    for row in extra[:SHOWN]:
        problems.append(f"events lane {lane}: {row[1]} event {row[3]} of track {row[2]} "
                        f"in cycle {row[0]} not expected")
    if len(missing) + len(extra) > 2 * SHOWN:
        problems.append(f"events lane {lane}: {len(missing)} missing and {len(extra)} "
                        f"unexpected events in all")
    return sum(want.values()), problems


def read_stream(path, name):
    if name == "bmu":
        return dumps.read_bmu(path)
    if name == "dec":
        return dumps.read_dec(path)
    if name == "tdet":
        return dumps.read_tdet(path)
    if name == "ppp":
        return dumps.read_ppp(path)
    return dumps.read_words(path)


def compare(name, lane, expected, seen, tracks, check_cycles):
    """Returns (words compared, list of mismatch texts)."""
    problems = []
    compared = 0
    expected_split = dumps.per_track(expected, 4)
    seen_split = dumps.per_track(seen, 4)
    for track in range(4):
        want = expected_split[track]
        have = seen_split[track]
        if track >= tracks and have:
            problems.append(f"{name} lane {lane} track {track}: {len(have)} words in an "
                            f"unused slot")
            continue
        shown = 0
        for index, (model_row, dump_row) in enumerate(zip(want, have)):
            compared += 1
            same = model_row[1:] == tuple(dump_row[1:]) if name != "bmu" else \
                list(model_row[2]) == list(dump_row[2])
            if check_cycles and model_row[0] != dump_row[0]:
                same = False
            if not same:
                if shown < SHOWN:
                    problems.append(f"{name} lane {lane} track {track} word {index}: "
                                    f"expected {_text(model_row)}, seen {_text(dump_row)}")
                shown += 1
        if shown > SHOWN:
            problems.append(f"{name} lane {lane} track {track}: {shown - SHOWN} more mismatches")
        if len(want) != len(have):
            problems.append(f"{name} lane {lane} track {track}: expected {len(want)} words, "
                            f"seen {len(have)}")
    return compared, problems


def _text(row):
    if isinstance(row[2], list):
        return f"cycle {row[0]} metrics {' '.join(str(value) for value in row[2])}"
    return f"cycle {row[0]} " + " ".join(str(value) for value in row[2:])


def reset_epochs(resets):
    """(first cycle, cycle after the last) of each stretch between resets."""
    epochs = []
    start = None
    for asserted, released in sorted(resets):
        epochs.append((start, asserted))
        start = released
    epochs.append((start, None))
    return epochs


def compare_output(beats, model_segments, resets, settle):
    """Check the output stream of each stretch between resets on its own.

    A reset cuts the stream, so the beats of a segment that were sent before
    it are not an error, and segments that the model finished within settle
    cycles before a reset may be missing. Returns (segments compared, sent
    segments, cut segments, problems).
    """
    compared = 0
    sent_all = []
    cut = 0
    problems = []
    for begin, end in reset_epochs(resets):
        def inside(cycle, begin=begin, end=end):
            return (begin is None or cycle >= begin) and (end is None or cycle < end)

        rows = [row for row in beats if inside(row[0])]
        if end is not None:
            last = max((index for index, row in enumerate(rows) if row[3]), default=-1)
            if last + 1 < len(rows):
                cut += 1
                rows = rows[:last + 1]
        expected = {track: [item for item in items if inside(item[0])]
                    for track, items in model_segments.items()}
        sent, found = out.parse_stream(rows)
        problems.extend(found)
        problems.extend(out.check_order(sent))
        if end is None:
            limit = (beats[-1][0] if beats else 0) - settle
        else:
            limit = end - settle
        count, found = out.compare_segments(sent, expected, limit)
        problems.extend(found)
        compared += count
        sent_all.extend(sent)
    for row in beats:
        if not any((begin is None or row[0] >= begin) and (end is None or row[0] < end)
                   for begin, end in reset_epochs(resets)):
            problems.append(f"out: beat at cycle {row[0]} while the block is in reset")
    return compared, sent_all, cut, problems


def compare_writer(lane, wr_rows, wb_rows, writes, params, resets, last_cycle):
    """Writer bus, gates and TREADY of one lane against the write formatter
    model, one stretch between resets at a time. Returns (cells compared,
    underruns predicted, problems)."""
    problems = []
    compared = 0
    underruns = 0
    tracks_per_lane = params[1]
    for begin, end in reset_epochs(resets):
        start = 0 if begin is None else begin
        stop = last_cycle if end is None else end - 1

        def inside(row, start=start, stop=stop):
            return start <= row[0] <= stop

        replay = regmap.RegisterReplay(*params, [write for write in writes if inside(write)])
        writer = wfmt.Writer(
            tracks_per_lane, lambda slot, replay=replay: replay.track(lane, slot),
            lambda slot, replay=replay: [cycle for cycle, _ in replay.track(
                lane, slot).command_writes(regmap.CTRL_SECTOR_ARM)], start)
        results = writer.run(
            lambda slot: [row[:1] + row[2:] for row in wr_rows if row[1] == slot and inside(row)],
            start, stop)
        for slot in range(tracks_per_lane):
            # the bus cycle after the last head cycle of a stretch is already
            # in the next reset
            strobes, gates, events, ready = [[item for item in items if item[0] <= stop]
                                             if items and isinstance(items[0], tuple) else
                                             [item for item in items if item <= stop]
                                             for items in results[slot]]
            underruns += len(events)
            seen = [(row[0], row[3], row[4]) for row in wb_rows
                    if row[1] == slot and row[2] and inside(row)]
            edges = []
            gate = 0
            for row in wb_rows:
                if row[1] == slot and inside(row) and row[5] != gate:
                    gate = row[5]
                    edges.append((row[0], gate))
            seen_ready = [row[0] for row in wr_rows if row[1] == slot and row[3] and inside(row)]
            for name, want, have in (("strobes", strobes, seen), ("gate", gates, edges),
                                     ("TREADY", ready, seen_ready)):
                compared += min(len(want), len(have))
                first = next((index for index, pair in enumerate(zip(want, have))
                              if pair[0] != pair[1]), None)
                if first is not None:
                    problems.append(f"writer {name} lane {lane} slot {slot} item {first}: "
                                    f"expected {want[first]}, seen {have[first]}")
                elif len(want) != len(have):
                    problems.append(f"writer {name} lane {lane} slot {slot}: expected "
                                    f"{len(want)}, seen {len(have)}")
    return compared, underruns, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder with the dumps")
    parser.add_argument("--expect", default="",
                        help="comma-separated streams that must be present "
                             "(fe,itr,eq,tdet,bmu,dec,out,events)")
    parser.add_argument("--no-cycles", action="store_true",
                        help="compare values and order only, not the cycle of each word")
    # regs.txt gives the cycle in which the units see a write, so the
    # specified timing needs no shift
    parser.add_argument("--image-latency", type=int, default=0,
                        help="cycles by which register images lag the logged cycle")
    parser.add_argument("--command-latency", type=int, default=0,
                        help="cycles by which command pulses lag the logged cycle")
    parser.add_argument("--unit-bus-latency", type=int, default=0,
                        help="cycles by which unit register bus requests lag the logged cycle")
    parser.add_argument("--slot-phase", type=int, default=0,
                        help="slot of the front end's output in cycle 0")
    parser.add_argument("--settle", type=int, default=4000,
                        help="cycles before the end of out.txt in which a finished "
                             "segment may still be unsent")
    args = parser.parse_args()

    expect = [name for name in args.expect.split(",") if name]
    for name in expect:
        if name not in STREAMS + ("out", "events", "wb"):
            print(f"CHECK FAILED: unknown stream {name}")
            return 1
    try:
        (lanes, tracks_per_lane, fir_taps), writes = dumps.read_regs(
            os.path.join(args.dir, "regs.txt"))
    except dumps.DumpError as error:
        print(f"CHECK FAILED: {error}")
        return 1
    replay = regmap.RegisterReplay(lanes, tracks_per_lane, fir_taps, writes)
    try:
        resets = dumps.read_resets(os.path.join(args.dir, "resets.txt"))
    except dumps.DumpError as error:
        print(f"CHECK FAILED: {error}")
        return 1
    timing = RegisterTiming(args.image_latency, args.command_latency, args.unit_bus_latency)

    problems = []
    summary = []
    model_segments = {}
    out_path = os.path.join(args.dir, "out.txt")
    check_out = os.path.exists(out_path) or "out" in expect
    for lane in range(lanes):
        present = [name for name in STREAMS
                   if os.path.exists(os.path.join(args.dir, f"{name}_l{lane}.txt"))]
        missing = [name for name in expect if name not in present and name in STREAMS]
        for name in missing:
            problems.append(f"{name}_l{lane}.txt: missing")
        if not present and not check_out:
            continue
        try:
            adc = dumps.read_adc(os.path.join(args.dir, f"adc_l{lane}.txt"))
            seen = {name: read_stream(os.path.join(args.dir, f"{name}_l{lane}.txt"), name)
                    for name in present}
        except dumps.DumpError as error:
            problems.append(str(error))
            continue
        if not adc:
            problems.append(f"adc_l{lane}.txt: empty")
            continue
        # a test that dumps the post-processor's words runs the lane with it
        post = "ppp" in present or "ppp" in expect
        streams = run_lane_epochs(adc, writes, (lanes, tracks_per_lane, fir_taps), lane,
                                  resets, timing, args.slot_phase, post)
        for slot in range(tracks_per_lane):
            model_segments[lane * tracks_per_lane + slot] = [
                item for stretch in streams for item in frm.segments(stretch.segment_words[slot])]
        # The monitors stop one edge before the ADC log does, so the lane's
        # streams are compared up to the last cycle that any of them reached.
        last_cycle = min(adc[-1][0], max((rows[-1][0] for rows in seen.values() if rows),
                                         default=adc[-1][0]))
        events_path = os.path.join(args.dir, f"events_l{lane}.txt")
        ppp_events_path = os.path.join(args.dir, f"ppp_events_l{lane}.txt")
        if os.path.exists(events_path) or "events" in expect:
            try:
                seen_events = dumps.read_events(events_path)
                if post:
                    seen_events += dumps.read_events(ppp_events_path)
            except dumps.DumpError as error:
                problems.append(str(error))
            else:
                compared, found = compare_events(
                    lane, expected_events(streams, last_cycle),
                    [row for row in seen_events if row[0] <= last_cycle])
                summary.append(f"events lane {lane}: {compared} expected, "
                               f"{len(seen_events)} seen")
                problems.extend(found)
        wr_path = os.path.join(args.dir, f"wr_l{lane}.txt")
        wb_path = os.path.join(args.dir, f"wb_l{lane}.txt")
        if os.path.exists(wr_path) or os.path.exists(wb_path) or "wb" in expect:
            try:
                wr_rows = dumps.read_wr(wr_path)
                wb_rows = dumps.read_wb(wb_path)
            except dumps.DumpError as error:
                problems.append(str(error))
            else:
                compared, underruns, found = compare_writer(
                    lane, wr_rows, wb_rows, writes, (lanes, tracks_per_lane, fir_taps), resets,
                    adc[-1][0])
                summary.append(f"writer lane {lane}: {compared} items compared, "
                               f"{underruns} underruns predicted")
                problems.extend(found)
                if not compared:
                    problems.append(f"writer lane {lane}: nothing was written, nothing checked")
        for name in present:
            expected = expected_rows(streams, name, last_cycle)
            compared, found = compare(name, lane, expected, seen[name], tracks_per_lane,
                                      not args.no_cycles)
            summary.append(f"{name} lane {lane}: {compared} words compared, "
                           f"{len(expected)} expected, {len(seen[name])} seen")
            problems.extend(found)
            if not expected and not seen[name]:
                problems.append(f"{name} lane {lane}: no words at all, nothing was checked")

    if check_out:
        try:
            beats = dumps.read_out(out_path)
        except dumps.DumpError as error:
            problems.append(str(error))
            beats = None
        if beats is not None:
            compared, sent, cut, found = compare_output(beats, model_segments, resets,
                                                        args.settle)
            problems.extend(found[:4 * SHOWN])
            if len(found) > 4 * SHOWN:
                problems.append(f"out: {len(found) - 4 * SHOWN} more segment problems")
            timeouts = sum(1 for segment in sent if segment.timeout)
            summary.append(f"out: {compared} segments compared, {len(sent)} sent "
                           f"({timeouts} TIMEOUT, {cut} cut by a reset), "
                           f"{sum(len(items) for items in model_segments.values())} expected")
            if not compared:
                problems.append("out: no segment was compared with the model")

    for line in summary:
        print(line)
    for refusal in replay.refused:
        print(f"note: write refused at cycle {refusal[0]} (0x{refusal[1]:05x}): {refusal[3]}")
    if not summary:
        problems.append("no stream dump found")
    for problem in problems:
        print(f"MISMATCH: {problem}")
    if problems:
        print(f"CHECK FAILED: {len(problems)} problems")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
