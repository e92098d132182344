"""Row order and segment comparison of the output stream, for a track that
starts a new sector while its old one is still queued."""

from rftmodel import out
from rftmodel.frm import PAR_NONE


def segment(cycle, track, row, timeout=False, overflow=False, fill=0):
    erase = 0xF if timeout else 0
    return out.SentSegment(cycle, track, row, [0] * 64 if timeout else [fill] * 64, [0] * 64, erase,
                           False, False, False, PAR_NONE if timeout else 0, overflow, timeout)


def stream(rows):
    """Segments in row order, each row taking 25 cycles from cycle 1000."""
    segments = []
    for index, members in enumerate(rows):
        for track, row, timeout in members:
            segments.append(segment(1000 + 25 * index, track, row, timeout, fill=row & 1))
    return segments


def model_of(track_rows):
    """Model segments of one track, as (finish cycle, segment)."""
    return [(cycle, segment(0, 0, row, fill=row & 1)) for cycle, row in track_rows]


# track 0 reads six rows in scheduler rows 0 to 5. Track 1 ends a two-row
# sector in scheduler row 1, and its new sector's rows 0 and 1 wait behind it
# and take the base 2.
BEHIND = [[(0, 0, False), (1, 0, False)], [(0, 1, False), (1, 1, False)],
          [(0, 2, False), (1, 0, False)], [(0, 3, False), (1, 1, False)],
          [(0, 4, False)], [(0, 5, False)]]


def test_new_sector_behind_a_queued_one_is_in_order():
    assert out.check_order(stream(BEHIND)) == []


def test_new_sector_ahead_of_its_old_rows_is_out_of_order():
    rows = [list(members) for members in BEHIND]
    rows[1] = [(0, 1, False), (1, 0, False)]
    rows[2] = [(0, 2, False), (1, 1, False)]
    assert out.check_order(stream(rows))


# Track 1 reads rows 0 to 3 in a first pass. Nothing takes part afterwards,
# so the next sector starts a new pass at row 0, in which track 1 finds its
# mark late, with B = 0, and sends only its rows 2 and 3.
NEW_PASS = [[(0, 0, False), (1, 0, False)], [(0, 1, False), (1, 1, False)],
            [(1, 2, False)], [(1, 3, False)],
            [(0, 0, False)], [(0, 1, False)], [(0, 2, False), (1, 2, False)],
            [(0, 3, False), (1, 3, False)]]


def test_late_rows_of_a_new_pass_are_in_order():
    assert out.check_order(stream(NEW_PASS)) == []


def test_late_rows_within_a_pass_are_out_of_order():
    # track 0 goes on from row 3 to row 4 across the point where the new
    # pass would start, so there was none
    rows = [list(members) for members in NEW_PASS]
    rows[4] = [(0, 4, False)]
    rows[5] = [(0, 5, False)]
    rows[6] = [(0, 6, False), (1, 2, False)]
    rows[7] = [(0, 7, False), (1, 3, False)]
    assert out.check_order(stream(rows))


def flywheel_stream(rows):
    """Like stream, with track 1 flywheeled (UNSYNC) throughout."""
    segments = stream(rows)
    for item in segments:
        item.unsync = item.track == 1 and not item.timeout
        if item.unsync:
            item.erase = 0xF
            item.parity = PAR_NONE
    return segments


# Track 1 flywheels ahead of its data and sends scheduler row 0 alone. Track
# 0, the first found track, joins with B = F = 1 and sends its row 0 in row 1.
FLYWHEEL_AHEAD = [[(1, 0, False)], [(0, 0, False), (1, 1, False)],
                  [(0, 1, False), (1, 2, False)], [(0, 2, False), (1, 3, False)]]


def test_first_found_track_lines_up_with_the_first_row():
    assert out.check_order(flywheel_stream(FLYWHEEL_AHEAD)) == []


def test_first_found_track_late_behind_flywheeled_rows_breaks_the_rule():
    # with B = 0 its row 0 would have been late in row 0
    rows = [[(0, 0, True), (1, 0, False)], [(0, 1, False), (1, 1, False)],
            [(0, 2, False), (1, 2, False)], [(1, 3, False)]]
    assert out.check_order(flywheel_stream(rows))


def test_later_found_track_may_time_out():
    # track 2 joins behind the found track 0, so a late row of it is legal
    rows = [[(0, 0, False), (1, 0, False)], [(0, 1, False), (1, 1, False), (2, 0, True)],
            [(0, 2, False), (1, 2, False), (2, 1, False)]]
    assert out.check_order(flywheel_stream(rows)) == []


def test_both_sectors_are_compared_in_order():
    expected = {0: model_of([(900 + row, row) for row in range(6)]),
                1: model_of([(900, 0), (950, 1), (960, 0), (990, 1)])}
    count, problems = out.compare_segments(stream(BEHIND), expected, 10 ** 6)
    assert count == 10 and problems == []


def test_timeout_of_a_new_row_is_not_blamed_on_the_old_row():
    # the new sector's row 1 is still being framed when its row times out,
    # and the old sector's row 1, long finished, must not count against it
    rows = [list(members) for members in BEHIND]
    rows[3] = [(0, 3, False), (1, 1, True)]
    expected = {0: model_of([(900 + row, row) for row in range(6)]),
                1: model_of([(900, 0), (950, 1), (960, 0), (5000, 1)])}
    count, problems = out.compare_segments(stream(rows), expected, 10 ** 6)
    assert count == 9 and problems == []

    # a new row 1 that was finished well before its row started is a fault
    expected[1][-1] = (990, expected[1][-1][1])
    _, problems = out.compare_segments(stream(rows), expected, 10 ** 6)
    assert len(problems) == 1 and "TIMEOUT" in problems[0]
