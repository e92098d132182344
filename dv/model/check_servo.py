#!/usr/bin/env python3
"""POST step of the servo tests: every record of the servo stream and the
servo registers read at the end against the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rftmodel import servo  # noqa: E402
from rftmodel.dumps import DumpError, read_regs, read_resets  # noqa: E402

# cycles from a frame close to its record, and from an event to its counter
LATENCY = 256
# cycles after its frame's close in which a record may still be formed
FORMING = 64
HEX = np.full(256, -1, dtype=np.int16)
for _digit in range(16):
    HEX[ord("0123456789abcdef"[_digit])] = _digit
    HEX[ord("0123456789ABCDEF"[_digit])] = _digit


def nonempty(path):
    if not os.path.exists(path):
        raise DumpError(f"{os.path.basename(path)}: missing")
    if os.path.getsize(path) == 0:
        raise DumpError(f"{os.path.basename(path)}: empty")


def read_samples(path):
    """servo_in.txt: (samples per cycle as int8, cycles with servo_frame high
    that start a new slot phase)."""
    nonempty(path)
    samples = []
    frames = []
    expected = 0
    name = os.path.basename(path)
    with open(path, "rb") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith(b"#") or not line.strip():
                continue
            first, _, body = line.strip().partition(b" ")
            try:
                cycle = int(first)
            except ValueError:
                raise DumpError(f"{name}:{number}: bad cycle {first!r}") from None
            if cycle != expected:
                raise DumpError(f"{name}:{number}: cycle {cycle}, expected {expected}")
            tokens = body.split()
            values = np.frombuffer(b"".join(token[:2] for token in tokens), dtype=np.uint8)
            if values.size != 2 * len(tokens) or any(len(token) not in (2, 3) for token in tokens):
                raise DumpError(f"{name}:{number}: token is not two hex digits and an optional *")
            digits = HEX[values].reshape(-1, 2)
            if (digits < 0).any():
                raise DumpError(f"{name}:{number}: token is not hex")
            samples.append((digits[:, 0] * 16 + digits[:, 1]).astype(np.uint8).view(np.int8))
            for index, token in enumerate(tokens):
                if len(token) == 3:
                    if token[2:] != b"*":
                        raise DumpError(f"{name}:{number}: token {token!r}")
                    frames.append(cycle + index)
            expected = cycle + len(tokens)
    if not samples:
        raise DumpError(f"{name}: no sample")
    return np.concatenate(samples), frames


def phase_changes(marks, resets):
    """The servo_frame cycles that can realign the slots: the first, every one
    not a multiple of 4 cycles after the one before, and the first after
    every reset."""
    marks = np.array(marks, dtype=np.int64)
    if not marks.size:
        return []
    keep = np.concatenate(([True], (np.diff(marks) % 4) != 0))
    for _, release in resets:
        after = np.searchsorted(marks, release)
        if after < marks.size:
            keep[after] = True
    return marks[keep].tolist()


def servo_writes(writes):
    """(cycle, head, offset, value) of the servo block's writes in regs.txt."""
    chosen = []
    for cycle, address, value in writes:
        if (address >> 14) & 0xF == servo.BLOCK:
            chosen.append((cycle, (address >> 12) & 0x3, address & 0xFFF, value))
    return chosen


def read_records(path):
    nonempty(path)
    records = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if len(parts) != 3:
                raise DumpError(f"servo_out.txt:{number}: expected 'cycle tdata tlast'")
            try:
                records.append((int(parts[0]), int(parts[1], 16), int(parts[2])))
            except ValueError as error:
                raise DumpError(f"servo_out.txt:{number}: {error}") from None
    return records


def read_end_registers(path):
    nonempty(path)
    reads = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if len(parts) != 4:
                raise DumpError(f"servo_regs_end.txt:{number}: expected 'cycle head offset value'")
            try:
                reads.append((int(parts[0]), int(parts[1]), int(parts[2], 16), int(parts[3], 16)))
            except ValueError as error:
                raise DumpError(f"servo_regs_end.txt:{number}: {error}") from None
    if not reads:
        raise DumpError("servo_regs_end.txt: no register read")
    return reads


def read_expect(path):
    expect = {"drop": {}, "word": {}}
    if not os.path.exists(path):
        return expect
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            try:
                if parts[0] == "drop" and len(parts) == 3:
                    expect["drop"][int(parts[1])] = int(parts[2])
                elif parts[0] == "word" and len(parts) == 4:
                    expect["word"].setdefault(int(parts[1]), []).append(
                        (int(parts[2], 16), bool(int(parts[3]))))
                else:
                    raise ValueError(f"unknown line {line.strip()!r}")
            except ValueError as error:
                raise DumpError(f"servo_expect.txt:{number}: {error}") from None
    return expect


def load(folder):
    """Reads a test folder and runs the model. Returns a dict of what the
    checks need."""
    samples, marks = read_samples(os.path.join(folder, "servo_in.txt"))
    _, writes = read_regs(os.path.join(folder, "regs.txt"))
    resets = read_resets(os.path.join(folder, "resets.txt"))
    writes = servo_writes(writes)
    return {"samples": samples, "marks": phase_changes(marks, resets), "writes": writes,
            "resets": resets}


def optional_records(expected, fates, end_cycle, reset_cycles):
    """Model records that may be missing from the stream without a drop: a
    disabled or restarted head makes no record from S + 2 on, including one
    whose frame had closed but whose record was still being formed, and a
    block reset also empties the head's FIFO entries."""
    optional = set()
    for (record, run), (_, transfer) in zip(expected, fates):
        if transfer is None and record.cycle >= min(run.stop, end_cycle) - FORMING:
            optional.add(id(record))
    for run in {id(run): run for _, run in expected}.values():
        if run.stop not in reset_cycles:
            continue
        indices = [index for index, (_, owner) in enumerate(expected) if owner is run]
        lost = 0
        for index in reversed(indices):
            if fates[index][1] is not None or lost > servo.SRV_FIFO_PER_HEAD:
                break
            optional.add(id(expected[index][0]))
            lost += 1
    return optional


def compare_head(head, model_runs, seen, end_cycle, reset_cycles, report):
    """Walks the model's records of a head and the stream's in order. Returns
    (matched, dropped records, mismatches, fates), with the fate of every
    model record as (record, cycle of its transfer or None)."""
    expected = [(record, run) for run in model_runs for record in run.records]
    matched = 0
    fates = []
    mismatches = 0
    position = 0
    for index, (cycle, value) in enumerate(seen):
        found = None
        for look in range(position, len(expected)):
            if expected[look][0].value == value:
                found = look
                break
        if found is None:
            mismatches += 1
            if mismatches <= 10:
                if position < len(expected):
                    model = expected[position][0]
                    report(f"head {head} record {index} (cycle {cycle}): seen "
                           f"{describe(value)}, model {describe(model.value)} "
                           f"(frame closed in cycle {model.cycle})")
                else:
                    report(f"head {head} record {index} (cycle {cycle}): seen {describe(value)}, "
                           f"the model has no further record")
            if position < len(expected):
                fates.append((expected[position][0], cycle))
            position += 1
            continue
        fates += [(record, None) for record, _ in expected[len(fates):found]]
        fates.append((expected[found][0], cycle))
        matched += 1
        position = found + 1
    fates += [(record, None) for record, _ in expected[len(fates):]]
    optional = optional_records(expected, fates, end_cycle, reset_cycles)
    dropped = [record for record, transfer in fates
               if transfer is None and id(record) not in optional]
    return matched, dropped, mismatches, fates


def fifo_latencies(fates, dropped, releases):
    """Latencies L (cycles from the model's frame close to the record reaching
    the FIFO) for which the head's two entries explain the stream: a record
    is dropped exactly when two earlier records of its head are accepted and
    not yet transferred at the start of its cycle, and a kept record is
    transferred from the cycle after it is made on. The FIFO is empty after
    every reset."""
    lost = {id(record) for record in dropped}
    fitting = []
    for latency in range(LATENCY + 1):
        pending = []
        epoch = None
        fits = True
        for record, transfer in fates:
            made = record.cycle + latency
            current = sum(1 for release in releases if release <= record.cycle)
            if current != epoch:
                pending, epoch = [], current
            pending = [cycle for cycle in pending if cycle >= made]
            if transfer is not None:
                if transfer <= made or len(pending) >= servo.SRV_FIFO_PER_HEAD:
                    fits = False
                    break
                pending.append(transfer)
            elif id(record) in lost and len(pending) < servo.SRV_FIFO_PER_HEAD:
                fits = False
                break
        if fits:
            fitting.append(latency)
    return fitting


def check_words(head, expected, found, report):
    """Every word the model found must be the next words of the pattern, equal
    in every data bit that was not erased. Returns the pattern's words that
    were not found."""
    position = 0
    for word in found:
        match = None
        for look in range(position, len(expected)):
            data, _ = expected[look]
            if (data ^ word.data) & ~word.erased_bits == 0:
                match = look
                break
        if match is None:
            report(f"head {head}: LPOS word {word.data:07x} (erased bits {word.erased_bits:07x}) "
                   f"found in cycle {word.cycle} is not a word of the pattern")
            continue
        position = match + 1
    if expected and not found:
        report(f"head {head}: none of the {len(expected)} LPOS words of the pattern was found")
    return len(expected) - len(found)


def describe(value):
    fields = servo.decode_record(value)
    return f"{value:016x} (" + " ".join(f"{key}={fields[key]}" for key in
                                        ("frame", "pes1", "pes2", "speed", "pes1_valid",
                                         "pes2_valid", "lpos_bit", "lpos_erased", "bad",
                                         "lock")) + ")"


def check(folder, quiet=False):
    problems = []

    def report(text):
        problems.append(text)
        if not quiet:
            print(f"  MISMATCH {text}")

    data = load(folder)
    records = read_records(os.path.join(folder, "servo_out.txt"))
    reads = read_end_registers(os.path.join(folder, "servo_regs_end.txt"))
    expect = read_expect(os.path.join(folder, "servo_expect.txt"))
    end_cycle = len(data["samples"])
    probes = [(cycle - LATENCY, cycle) for cycle, _, offset, _ in reads if offset == servo.STATUS]
    results, registers = servo.run_model(data["samples"], data["writes"], data["marks"],
                                         data["resets"], probes=probes)

    for cycle, value, last in records:
        if last != 1:
            report(f"record in cycle {cycle} has tlast {last}")
    by_head = {head: [(cycle, value) for cycle, value, _ in records if value & 3 == head]
               for head in range(servo.HEADS)}
    total = 0
    drops = {}
    latencies = set(range(LATENCY + 1))
    for head in range(servo.HEADS):
        matched, dropped, mismatches, fates = compare_head(
            head, results[head].runs, by_head[head], end_cycle,
            {assert_cycle for assert_cycle, _ in data["resets"]}, report)
        if dropped and not mismatches:
            fitting = fifo_latencies(fates, dropped, registers.releases)
            if not fitting:
                report(f"head {head}: the {len(dropped)} records missing from the stream are not "
                       f"those that two FIFO entries per head drop, for any latency up to "
                       f"{LATENCY} cycles")
            else:
                print(f"head {head}: the missing records are the FIFO's drops for a record "
                      f"latency of {fitting[0]} to {fitting[-1]} cycles")
                latencies &= set(fitting)
                if not latencies:
                    report(f"head {head}: no record latency explains the drops of every head")
        total += matched
        drops[head] = dropped
        counts = results[head].counts()
        print(f"head {head}: model {counts['FRAME']} records ({counts['BAD_FRAME']} bad, "
              f"{counts['LOSS']} losses, {counts['WORD']} words, {counts['ERASED_WORD']} erased), "
              f"stream {len(by_head[head])}, matched {matched}, missing {len(dropped)}, "
              f"differing {mismatches}")

    totals = {name: sum(results[head].counts()[name] for head in range(servo.HEADS))
              for name in servo.EVENT_NAMES.values()}
    print("block: model " + ", ".join(f"{count} {name}" for name, count in totals.items()))

    compared = 0
    unpredicted = []
    overflow_offset = servo.COUNT_BASE + 4 * servo.EVT_OVERFLOW
    lo_read = None
    for cycle, head, offset, value in reads:
        if offset == overflow_offset or offset == servo.IRQ_STATUS:
            # the counter is the block's and counts the drops of every head,
            # the status bit is the head's own
            block = offset == overflow_offset
            cleared = [c for c, h, o, v in registers.writes if (block or h == head)
                       and o == offset and c <= cycle
                       and (block or (v >> servo.IRQ_BIT[servo.EVT_OVERFLOW]) & 1)]
            since = cleared[-1] if cleared else -1
            released = max([r for r in registers.releases if r <= cycle], default=-1)
            if released > since:
                since = released + LATENCY
            owners = range(servo.HEADS) if block else (head,)
            lost = [record for owner in owners for record in drops[owner]
                    if record.cycle >= since - LATENCY]
            if cleared and any(record.cycle < since + LATENCY for record in lost):
                report(f"head {head} offset {offset:03x}: a record went missing near the "
                       f"clear in cycle {since}, so the drop count is undecided")
                continue
            if block:
                compared += 1
                if value != min(len(lost), servo.CNT_MAX):
                    first = min((record.cycle for record in lost), default=None)
                    report(f"SRV_COUNT_OVERFLOW read through head {head} reads {value}, but "
                           f"{len(lost)} records of the block are missing from the stream"
                           + (f" (first made in cycle {first})" if lost else ""))
            elif (value >> servo.IRQ_BIT[servo.EVT_OVERFLOW]) & 1 != int(bool(lost)):
                report(f"head {head} SRV_IRQ_STATUS.OVERFLOW is "
                       f"{(value >> servo.IRQ_BIT[servo.EVT_OVERFLOW]) & 1} with {len(lost)} "
                       f"records missing")
        prediction = servo.expected_register(results, registers, head, offset, cycle, LATENCY,
                                             lo_read if offset == servo.LAST_HI else None)
        if offset == servo.LAST_LO:
            lo_read = (cycle, value)
        if prediction is None:
            if offset != overflow_offset:
                unpredicted.append(f"{head}:{offset:03x}")
            continue
        mask, values = prediction
        compared += 1
        if value & mask not in {option & mask for option in values}:
            options = ", ".join(f"{option & mask:x}" for option in sorted(values)[:4])
            report(f"head {head} register {offset:03x} read in cycle {cycle}: {value:x} "
                   f"under mask {mask:x}, model {options}")

    for head, count in expect["drop"].items():
        if len(drops[head]) != count:
            report(f"head {head}: the test expects {count} dropped records, "
                   f"{len(drops[head])} are missing")
    for head, words in expect["word"].items():
        missed = check_words(head, words, results[head].words, report)
        if missed:
            print(f"head {head}: {missed} of the {len(words)} LPOS words of the pattern not found "
                  f"(a sync bit erased, or passed before the framer had 36 bits)")

    print(f"records compared: {total}, end registers compared: {compared}"
          + (f", not predicted: {' '.join(unpredicted)}" if unpredicted else ""))
    if total == 0:
        report("no record was compared")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder")
    args = parser.parse_args()
    try:
        problems = check(args.dir)
    except DumpError as error:
        print(f"servo check FAIL: {error}")
        return 1
    if problems:
        print(f"servo check FAIL: {len(problems)} differences")
        return 1
    print("servo check PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
