"""Readers for the testbench's per-test dump folder."""

import os
import re


class DumpError(Exception):
    """A dump file is missing or has a line that does not parse."""


def _lines(path):
    if not os.path.exists(path):
        raise DumpError(f"{os.path.basename(path)}: missing")
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            yield number, text


def _ints(path, number, text, count, base=10):
    parts = text.split()
    if len(parts) != count:
        raise DumpError(f"{os.path.basename(path)}:{number}: expected {count} fields, "
                        f"found {len(parts)}")
    try:
        return [int(part, base) for part in parts]
    except ValueError as error:
        raise DumpError(f"{os.path.basename(path)}:{number}: {error}") from None


def read_regs(path):
    """Return ((lanes, tracks_per_lane, fir_taps), [(cycle, addr, data), ...])."""
    if not os.path.exists(path):
        raise DumpError("regs.txt: missing")
    with open(path, encoding="ascii") as handle:
        header = handle.readline()
    match = re.match(r"#\s*(\d+)\s+(\d+)\s+(\d+)\s*$", header)
    if not match:
        raise DumpError("regs.txt:1: header is not '# NUM_LANES TRACKS_PER_LANE FIR_TAPS'")
    params = tuple(int(value) for value in match.groups())
    writes = []
    for number, text in _lines(path):
        parts = text.split()
        if len(parts) != 3:
            raise DumpError(f"regs.txt:{number}: expected 3 fields")
        try:
            writes.append((int(parts[0]), int(parts[1], 16), int(parts[2], 16)))
        except ValueError as error:
            raise DumpError(f"regs.txt:{number}: {error}") from None
    return params, writes


def read_adc(path):
    """Return a list of (cycle, sample, frame) with consecutive cycles."""
    rows = [tuple(_ints(path, number, text, 3)) for number, text in _lines(path)]
    for index in range(1, len(rows)):
        if rows[index][0] != rows[index - 1][0] + 1:
            raise DumpError(f"{os.path.basename(path)}: cycle {rows[index][0]} "
                            f"does not follow {rows[index - 1][0]}")
    return rows


def read_words(path):
    """fe/itr/eq dumps: list of (cycle, track, value, flags)."""
    return [tuple(_ints(path, number, text, 4)) for number, text in _lines(path)]


def read_bmu(path):
    """bmu dump: list of (cycle, track, [m0..m31])."""
    rows = []
    for number, text in _lines(path):
        values = _ints(path, number, text, 34)
        rows.append((values[0], values[1], values[2:]))
    return rows


def read_dec(path):
    """dec dump: list of (cycle, track, bit, rel, y, flags)."""
    return [tuple(_ints(path, number, text, 6)) for number, text in _lines(path)]


def read_ppp(path):
    """ppp dump: list of (cycle, track, bit, rel, flags, bitpos, row, seg_flags, parity)."""
    return [tuple(_ints(path, number, text, 9)) for number, text in _lines(path)]


def read_wr(path):
    """wr dump: list of (cycle, slot, tvalid, tready, byte, last)."""
    return [tuple(_ints(path, number, text, 6)) for number, text in _lines(path)]


def read_wb(path):
    """wb dump: list of (cycle, slot, strobe, nrz, precomp, gate)."""
    return [tuple(_ints(path, number, text, 6)) for number, text in _lines(path)]


def read_tdet(path):
    """tdet dump: list of (cycle, track, bit, y, s, flags)."""
    return [tuple(_ints(path, number, text, 6)) for number, text in _lines(path)]


def read_out(path):
    """out dump: list of (cycle, tdata, tuser, tlast)."""
    rows = []
    for number, text in _lines(path):
        parts = text.split()
        if len(parts) != 4:
            raise DumpError(f"out.txt:{number}: expected 4 fields")
        try:
            rows.append((int(parts[0]), int(parts[1], 16), int(parts[2], 16), int(parts[3])))
        except ValueError as error:
            raise DumpError(f"out.txt:{number}: {error}") from None
    return rows


EVENT_UNITS = ("fe", "itr", "frm", "ppp", "wfmt")


def read_events(path):
    """events_l<L>.txt: list of (cycle, unit, slot, code)."""
    rows = []
    for number, text in _lines(path):
        parts = text.split()
        if len(parts) != 4 or parts[1] not in EVENT_UNITS:
            raise DumpError(f"{os.path.basename(path)}:{number}: expected "
                            f"'<cycle> <unit> <slot> <code>'")
        try:
            rows.append((int(parts[0]), parts[1], int(parts[2]), int(parts[3])))
        except ValueError as error:
            raise DumpError(f"{os.path.basename(path)}:{number}: {error}") from None
    return rows


def read_written(path):
    """written_t<G>.txt: dict sector -> list of bits."""
    sectors = {}
    for number, text in _lines(path):
        parts = text.split()
        if len(parts) != 2 or set(parts[1]) - {"0", "1"}:
            raise DumpError(f"{os.path.basename(path)}:{number}: expected '<sector> <bits>'")
        sectors[int(parts[0])] = [int(bit) for bit in parts[1]]
    return sectors


def per_track(rows, tracks):
    """Split rows whose second field is the track into one list per track."""
    split = {track: [] for track in range(tracks)}
    for row in rows:
        if row[1] not in split:
            raise DumpError(f"track {row[1]} out of range at cycle {row[0]}")
        split[row[1]].append(row)
    return split


def write_regs(path, params, writes):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("# {} {} {}\n".format(*params))
        for cycle, addr, data in writes:
            handle.write(f"{cycle} {addr:05x} {data:08x}\n")


def write_rows(path, rows):
    """Write rows of integers (lists are flattened) one per line."""
    with open(path, "w", encoding="ascii") as handle:
        for row in rows:
            values = []
            for item in row:
                values.extend(item if isinstance(item, (list, tuple)) else [item])
            handle.write(" ".join(str(value) for value in values) + "\n")


def read_resets(path):
    """resets.txt: (assert cycle, first cycle out of reset) of every reset
    after the first. A missing file means that the test reset the block once."""
    if not os.path.exists(path):
        return []
    return [tuple(_ints(path, number, text, 2)) for number, text in _lines(path)]
