"""Output stream: segment beats, TUSER fields and the row order, per the
interface chapter and the output scheduler chapter."""

from dataclasses import dataclass

from .fixed import field
from .frm import PAR_NONE, SEG_RESYNC, SEG_SYNC, SEG_UNSYNC

BEATS = 5
TU_TRACK = (0, 5)
TU_ROW = (5, 12)
TU_BEAT = (17, 3)
TU_ERASE = (20, 4)
TU_SYNC = 24
TU_RESYNC = 25
TU_PARITY = (26, 2)
TU_OVERFLOW = 28
TU_TIMEOUT = 29
TU_UNSYNC = 30
TU_RESERVED = 31

# A segment is counted in its ring five cycles after its last framing word,
# and we allow the scheduler a margin to decide its row before a TIMEOUT of
# a segment that was already there is called wrong. Segments older than
# STALE cycles belong to an earlier sector.
COMMIT_DELAY = 5
DECIDE_MARGIN = 16
STALE = 20000


@dataclass
class SentSegment:
    cycle: int
    track: int
    row: int
    bits: list
    rels: list
    erase: int
    sync: bool
    resync: bool
    unsync: bool
    parity: int
    overflow: bool
    timeout: bool

    @property
    def seg_flags(self):
        return (SEG_SYNC if self.sync else 0) | (SEG_RESYNC if self.resync else 0) | \
            (SEG_UNSYNC if self.unsync else 0)


def tuser_fields(tuser):
    return {
        "track": field(tuser, *TU_TRACK),
        "row": field(tuser, *TU_ROW),
        "beat": field(tuser, *TU_BEAT),
        "erase": field(tuser, *TU_ERASE),
        "sync": bool((tuser >> TU_SYNC) & 1),
        "resync": bool((tuser >> TU_RESYNC) & 1),
        "parity": field(tuser, *TU_PARITY),
        "overflow": bool((tuser >> TU_OVERFLOW) & 1),
        "timeout": bool((tuser >> TU_TIMEOUT) & 1),
        "unsync": bool((tuser >> TU_UNSYNC) & 1),
        "reserved": (tuser >> TU_RESERVED) & 1,
    }


def parse_stream(rows):
    """Group accepted beats into segments. Returns (segments, problems)."""
    segments = []
    problems = []
    index = 0
    while index < len(rows):
        group = rows[index:index + BEATS]
        index += BEATS
        first = tuser_fields(group[0][2])
        where = f"segment at cycle {group[0][0]}"
        if len(group) < BEATS:
            problems.append(f"{where}: only {len(group)} beats at the end of the stream")
            break
        for beat, (_, _, tuser, last) in enumerate(group):
            fields = tuser_fields(tuser)
            if fields["beat"] != beat:
                problems.append(f"{where}: beat {beat} carries BEAT {fields['beat']}")
            if last != (beat == BEATS - 1):
                problems.append(f"{where}: TLAST {last} on beat {beat}")
            if fields["reserved"]:
                problems.append(f"{where}: reserved TUSER bit set")
            if (tuser & ~(0x7 << TU_BEAT[0])) != (group[0][2] & ~(0x7 << TU_BEAT[0])):
                problems.append(f"{where}: TUSER changes on beat {beat}")
        data = [row[1] for row in group]
        segment = SentSegment(
            group[0][0], first["track"], first["row"],
            [(data[0] >> bit) & 1 for bit in range(64)],
            [(data[1 + bit // 16] >> (4 * (bit % 16))) & 0xF for bit in range(64)],
            first["erase"], first["sync"], first["resync"], first["unsync"],
            first["parity"], first["overflow"], first["timeout"])
        if segment.timeout or segment.unsync:
            if segment.erase != 0xF or segment.parity != PAR_NONE:
                problems.append(f"{where}: TIMEOUT/UNSYNC with ERASE {segment.erase:x} "
                                f"PARITY {segment.parity}")
        if segment.timeout and (any(data) or segment.sync or segment.resync or segment.unsync):
            problems.append(f"{where}: TIMEOUT segment with data or sync flags")
        segments.append(segment)
    return segments, problems


def pass_starts(segments):
    """For each position, whether a new pass can have started right before it.

    The scheduler starts a new pass when no track takes part, so no sector
    can go on across the pass's first segment. A sector goes on where a
    track's next segment has a higher row than its last one.
    """
    depth = [0] * (len(segments) + 1)
    last = {}
    for index, segment in enumerate(segments):
        previous = last.get(segment.track)
        if previous is not None and segment.row > segments[previous].row:
            depth[previous + 1] += 1
            depth[index + 1] -= 1
        last[segment.track] = index
    starts = []
    going_on = 0
    for position in range(len(segments) + 1):
        going_on += depth[position]
        starts.append(going_on == 0)
    return starts


def check_order(segments):
    """Scheduler rows in order, tracks in global order within a row.

    A track sends its row r in scheduler row B + r and shows r in TUSER. The
    first segment of its sector fixes B. It keeps B = 0 where that is in
    order, and otherwise joins the current row if the track order and
    OVERFLOW allow it and opens the next one if not. A track that rejoins in
    the same pass starts its sector at row 0 unless rows were discarded,
    which OVERFLOW shows. Rows that B = 0 puts below the next row are
    dropped late, so the first sector of a track in a pass may start higher.

    When no track takes part, the scheduler starts a new pass at row 0 with
    every B at 0. The stream shows that only as the next row, so rows are
    counted on, and every base is taken again where a track's row goes back
    to a value above 0 and a new pass can have started.

    The first found track of a pass lines its row 0 up with the pass's first
    row F, so rows that flywheeled tracks sent alone before it never make it
    late. A TIMEOUT of a track ahead of its first found segment, where the
    pass so far holds flywheeled (UNSYNC) segments and TIMEOUTs only, breaks
    that rule. A new pass is assumed wherever one can have started, and the
    rule is not applied to a pass with a discard (OVERFLOW).
    """
    problems = []
    base = {}
    last_user = {}
    last_index = {}
    last_row = -1
    last_track = -1
    last_overflow = False
    starts = pass_starts(segments)
    pass_found = False
    pass_overflow = False
    early_timeouts = {}
    for index, segment in enumerate(segments):
        def in_order(row):
            return (last_row < 0 or row > last_row
                    or (row == last_row and segment.track > last_track))
        went_back = segment.track in last_user and segment.row <= last_user[segment.track]
        restart = segment.row == 0 or segment.overflow
        new_pass = went_back and any(starts[last_index[segment.track] + 1:index + 1])
        if new_pass:
            pass_found = False
            pass_overflow = False
            early_timeouts.clear()
            if not restart:
                base.clear()
        if segment.track not in base or (went_back and restart):
            base[segment.track] = 0
            if not in_order(segment.row):
                same_row = segment.track > last_track and segment.overflow == last_overflow
                join_row = last_row if same_row else last_row + 1
                base[segment.track] = max(0, join_row - segment.row)
        row = segment.row + base[segment.track]
        if not in_order(row):
            problems.append(f"segment at cycle {segment.cycle}: track {segment.track} row "
                            f"{segment.row} (scheduler row {row}) after track {last_track} "
                            f"scheduler row {last_row}")
        last_row = row
        last_track = segment.track
        last_overflow = segment.overflow
        last_user[segment.track] = segment.row
        last_index[segment.track] = index

        # first row F of the pass
        pass_overflow = pass_overflow or segment.overflow
        if segment.timeout:
            if not pass_found:
                early_timeouts.setdefault(segment.track, segment)
        elif not segment.unsync:
            late = early_timeouts.get(segment.track)
            if not pass_found and late is not None and not pass_overflow:
                problems.append(f"segment at cycle {segment.cycle}: track {segment.track} is the "
                                f"first found track of its pass, but its row {late.row} timed out "
                                f"at cycle {late.cycle} behind flywheeled rows alone")
            pass_found = True
    return problems


def timeout_owner(model, position, row):
    """Index of the model segment that a TIMEOUT of row owes, or None.

    A TIMEOUT belongs to the sector whose segments the track is sending, so
    we look from the next unmatched segment on, into at most the next sector.
    A new sector takes its base only after the old one has left, and before
    that it sends no TIMEOUT.
    """
    sectors = 0
    for index in range(position, len(model)):
        item = model[index][1]
        if index > position and item.row <= model[index - 1][1].row:
            sectors += 1
            if sectors > 1:
                return None
        if item.row == row:
            return index
    return None


def compare_segments(sent, expected, settle_cycle):
    """Compare the sent segments of each global track with the model's.

    expected maps a global track to its model segments as (cycle, Segment),
    with the cycle of the segment's last framing word. A model segment that
    is not sent counts as a problem unless a TIMEOUT of its track and row was
    sent, a later row shows that rows were discarded, or it was finished
    after settle_cycle. Returns (segments compared, problems).
    """
    problems = []
    compared = 0
    by_track = {}
    row_start = {}
    start = None
    for index, segment in enumerate(sent):
        by_track.setdefault(segment.track, []).append(segment)
        if index == 0 or segment.row != sent[index - 1].row:
            start = segment.cycle
        row_start[id(segment)] = start
    overflow_seen = any(segment.overflow for segment in sent)
    for track in sorted(set(by_track) | set(expected)):
        model = list(expected.get(track, []))
        timeouts = {segment.row for segment in by_track.get(track, []) if segment.timeout}
        position = 0
        # A track that joins while the others are far into their sector
        # sends its framing row r as scheduler row B + r. The model does not
        # know B, so the first segment sent of a sector fixes it: B is that
        # segment's row when the sector has no framing row of that number.
        base = 0
        for segment in by_track.get(track, []):
            if segment.timeout:
                owner = timeout_owner(model, position, segment.row)
                if owner is None:
                    continue
                finished = model[owner][0]
                decided = row_start[id(segment)]
                if finished + COMMIT_DELAY + DECIDE_MARGIN < decided and decided - finished < STALE:
                    problems.append(f"track {track} row {segment.row}: TIMEOUT in the row sent "
                                    f"from cycle {decided}, although the model finished the "
                                    f"segment at cycle {finished}")
                continue
            if position < len(model) and model[position][1].row == 0:
                rows = {item.row for _, item in model[position:]}
                base = 0 if segment.row in rows else segment.row
            while position < len(model) and model[position][1].row != segment.row - base:
                _, skipped = model[position]
                if skipped.row not in timeouts and not overflow_seen:
                    problems.append(f"track {track} row {skipped.row}: model segment not sent")
                position += 1
            if position == len(model):
                problems.append(f"track {track} row {segment.row} at cycle {segment.cycle}: "
                                f"no model segment")
                continue
            _, want = model[position]
            position += 1
            compared += 1
            differences = []
            if segment.bits != want.bits:
                differences.append("bits")
            if segment.rels != want.rels:
                differences.append("reliabilities")
            if segment.erase != want.erase:
                differences.append(f"ERASE {segment.erase:x} not {want.erase:x}")
            if segment.seg_flags != want.seg_flags:
                differences.append(f"SYNC/RESYNC/UNSYNC {segment.seg_flags} not {want.seg_flags}")
            if segment.parity != want.parity:
                differences.append(f"PARITY {segment.parity} not {want.parity}")
            if differences:
                problems.append(f"track {track} row {segment.row} at cycle {segment.cycle}: "
                                + ", ".join(differences))
        for cycle, skipped in model[position:]:
            if cycle <= settle_cycle and skipped.row not in timeouts:
                problems.append(f"track {track} row {skipped.row}: model segment finished at "
                                f"cycle {cycle} was never sent")
    return compared, problems
