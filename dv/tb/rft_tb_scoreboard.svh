// Output stream scoreboard. Expected segments come from the sector formatter's
// codewords, so nothing here depends on the design. A phase is one sector per
// participating track; finish_phase() checks that none is missing.

class rft_tb_scoreboard;
  // track expectation modes
  localparam int Strict = 0;
  localparam int Lenient = 1;
  localparam int Absent = 2;

  // TUSER fields
  localparam int TuRowLsb = 5;
  localparam int TuBeatLsb = 17;
  localparam int TuEraseLsb = 20;
  localparam int TuSync = 24;
  localparam int TuResync = 25;
  localparam int TuParityLsb = 26;
  localparam int TuOverflow = 28;
  localparam int TuTimeout = 29;
  localparam int TuUnsync = 30;
  localparam int ParOk = 0;
  localparam int ParFail = 1;
  localparam int ParCorrected = 2;
  localparam int ParNone = 3;

  int            num_tracks;
  int            mode[int];
  int            rows[int];
  bit     [63:0] codeword[int];
  bit     [ 3:0] erase_ok[int];
  bit     [ 3:0] erase_any[int];
  bit            unsync_ok[int];
  bit            unsync_need[int];
  bit            resync_need[int];
  bit            optional[int];
  bit            errors_ok[int];
  int            row_limit[int];
  bit            rebased[int];
  int            base[int];
  bit            may_shift[int];
  // tracks that read several sectors in a phase, with the rows of each and
  // the index of the sector being sent
  int            sector_rows[int];
  int            last_user_row[int];
  int            sector_index[int];
  bit            overflow_ok;
  bit            missing_ok;
  bit            count_bit_errors;
  bit            corrections_ok;
  int            corrected[int];
  int            failed[int];

  // what was seen, by segment key
  int            seen[int];
  bit     [63:0] seen_data[int];
  bit     [31:0] seen_user[int];

  // segment being assembled
  int            beat_count;
  bit     [63:0] beat_data          [5];
  bit     [31:0] beat_user          [5];
  int            last_row;
  int            last_track;
  bit            last_overflow;

  longint        checks;
  int            errors;
  int            bit_errors;
  int            stray_bit_errors;
  int            erased_groups;
  int            segments;
  int            timeouts;
  int            overflow_rows;
  int            max_messages;

  function new(int tracks);
    num_tracks = tracks;
    checks = 0;
    errors = 0;
    bit_errors = 0;
    stray_bit_errors = 0;
    erased_groups = 0;
    segments = 0;
    timeouts = 0;
    overflow_rows = 0;
    max_messages = 20;
    count_bit_errors = 0;
    corrections_ok = 0;
    new_phase();
  endfunction

  static function int key(int track, int row);
    return track * 4096 + row;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_messages) $error("scoreboard: %s", text);
  endfunction

  function void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // expectations
  function void new_phase();
    mode.delete();
    rows.delete();
    codeword.delete();
    erase_ok.delete();
    erase_any.delete();
    unsync_ok.delete();
    unsync_need.delete();
    resync_need.delete();
    optional.delete();
    errors_ok.delete();
    row_limit.delete();
    rebased.delete();
    base.delete();
    may_shift.delete();
    sector_rows.delete();
    last_user_row.delete();
    sector_index.delete();
    corrected.delete();
    failed.delete();
    seen.delete();
    seen_data.delete();
    seen_user.delete();
    overflow_ok = 0;
    missing_ok = 0;
    beat_count = 0;
    last_row = -1;
    last_track = -1;
    last_overflow = 0;
    for (int t = 0; t < num_tracks; t++) mode[t] = Absent;
  endfunction

  function void expect_sector(int track, bit [63:0] words[$]);
    mode[track] = Strict;
    rows[track] = words.size();
    row_limit[track] = words.size();
    foreach (words[r]) codeword[key(track, r)] = words[r];
  endfunction

  function void expect_lenient(int track);
    mode[track] = Lenient;
  endfunction

  // the group holding codeword bit position may be erased, and one of the
  // groups within tolerance must be
  function void expect_erasure(int track, int row, int position, int tolerance);
    int k = key(track, row);
    bit [3:0] groups = 0;
    for (int p = position - tolerance; p <= position + tolerance; p++) begin
      if (p >= 0 && p < 64) groups[p/16] = 1;
    end
    erase_ok[k]  = erase_ok.exists(k) ? (erase_ok[k] | groups) : groups;
    erase_any[k] = groups;
  endfunction

  function void allow_erasure(int track, int row, bit [3:0] groups);
    int k = key(track, row);
    erase_ok[k] = erase_ok.exists(k) ? (erase_ok[k] | groups) : groups;
  endfunction

  // rows from first on may be missing, timed out or absent; rows from limit
  // on must not be sent at all
  function void allow_cut(int track, int first, int limit);
    for (int r = first; r < rows[track]; r++) begin
      optional[key(track, r)]  = 1;
      unsync_ok[key(track, r)] = 1;
    end
    row_limit[track] = limit;
  endfunction

  function void allow_errors(int track, int first, int last);
    for (int r = first; r <= last; r++) begin
      errors_ok[key(track, r)] = 1;
      allow_erasure(track, r, 4'hF);
    end
  endfunction

  function void allow_unsync(int track, int first, int last);
    for (int r = first; r <= last; r++) unsync_ok[key(track, r)] = 1;
  endfunction

  function void expect_unsync(int track, int first, int last);
    for (int r = first; r <= last; r++) begin
      unsync_ok[key(track, r)]   = 1;
      unsync_need[key(track, r)] = 1;
    end
  endfunction

  function void expect_resync(int track, int row);
    resync_need[key(track, row)] = 1;
  endfunction

  // one accepted beat
  function void beat(bit [63:0] data, bit [31:0] user, bit last);
    int beat_index = int'(user[TuBeatLsb+:3]);
    check(beat_index == beat_count, $sformatf(
          "beat index %0d where %0d was due", beat_index, beat_count));
    check(last == (beat_count == 4), $sformatf("TLAST %0d on beat %0d", last, beat_count));
    check(user[31] == 1'b0, "reserved TUSER bit set");
    if (beat_count > 0) begin
      check((user & ~32'h000E_0000) == (beat_user[0] & ~32'h000E_0000), $sformatf(
            "TUSER changed inside a segment: %08h after %08h", user, beat_user[0]));
    end
    beat_data[beat_count] = data;
    beat_user[beat_count] = user;
    if (last || beat_count == 4) begin
      segment();
      beat_count = 0;
    end else begin
      beat_count++;
    end
  endfunction

  function bit in_order(int scheduler_row, int track);
    return last_row < 0 || scheduler_row > last_row || (scheduler_row == last_row && track > last_track);
  endfunction

  function void segment();
    bit [31:0] user = beat_user[0];
    int track = int'(user[4:0]);
    int row = int'(user[TuRowLsb+:12]);
    int scheduler_row;
    int k;
    bit [3:0] erase = user[TuEraseLsb+:4];
    int parity = int'(user[TuParityLsb+:2]);
    bit flywheel = user[TuTimeout] || user[TuUnsync];
    bit [63:0] hard = beat_data[0];
    bit [63:0] want;
    bit shift;
    segments++;
    if (user[TuTimeout]) timeouts++;

    check(track < num_tracks, $sformatf("segment of track %0d, which is not built", track));
    if (track >= num_tracks) return;
    // A track that reads several sectors starts the next one when its row
    // goes back, and that sector takes a row base of its own
    if (sector_rows.exists(track)) begin
      bit went_back = last_user_row.exists(track) && row <= last_user_row[track];
      if (went_back) begin
        sector_index[track] = sector_index.exists(track) ? sector_index[track] + 1 : 1;
        base.delete(track);
        may_shift.delete(track);
        rebased[track] = 1'b1;
      end
      last_user_row[track] = row;
    end
    // A late-starting track sends its row r in scheduler row B + r and shows
    // r in TUSER. B is fixed by its first segment, which joins the current
    // row if the track order and OVERFLOW allow it and opens the next one
    // otherwise. The stream cannot tell a later row apart when no lower track
    // sends in it, so the earliest row is taken. The first segment need not
    // be row 0, because rows that the track's own B = 0 put below the next
    // row are dropped late, so B is never taken below 0.
    //
    // When no track takes part, the scheduler returns to row 0 and every B
    // to 0, and the next sector starts a new pass. The stream shows that
    // only as the next row, so we keep counting rows across passes, and the
    // bases of the new pass are taken again from the first segment of every
    // sector. A phase reads one sector per track unless sector_rows says
    // otherwise, so no base is left over from an earlier pass.
    if (rebased.exists(track) && !base.exists(track)) begin
      int join_row;
      if (last_row >= 0 && track > last_track && user[TuOverflow] == last_overflow)
        join_row = last_row;
      else join_row = last_row + 1;
      base[track] = join_row > row ? join_row - row : 0;
      may_shift[track] = join_row == last_row && join_row >= row;
    end
    scheduler_row = base.exists(track) ? row + base[track] : row;

    // A first segment that joined the current row may have opened the next
    // one instead, which a later segment of the track shows
    shift = may_shift.exists(track) && may_shift[track];
    if (shift && !in_order(scheduler_row, track) && in_order(scheduler_row + 1, track)) begin
      base[track]++;
      scheduler_row++;
      may_shift[track] = 1'b0;
    end

    // scheduler rows in order, tracks in order within a row
    check(in_order(scheduler_row, track), $sformatf(
          "segment track %0d row %0d (scheduler row %0d) after track %0d scheduler row %0d",
          track,
          row,
          scheduler_row,
          last_track,
          last_row
          ));
    if (scheduler_row > last_row + 1 && !user[TuOverflow])
      check(missing_ok, $sformatf(
            "scheduler row %0d follows row %0d without OVERFLOW", scheduler_row, last_row));
    last_row = scheduler_row;
    last_track = track;
    last_overflow = user[TuOverflow];
    if (sector_index.exists(track)) row += sector_index[track] * sector_rows[track];
    k = key(track, row);

    check(!seen.exists(k), $sformatf("track %0d row %0d sent twice", track, row));
    seen[k] = seen.exists(k) ? seen[k] + 1 : 1;
    for (int b = 0; b < 5; b++) begin
      seen_data[k*8+b] = beat_data[b];
      seen_user[k*8+b] = beat_user[b];
    end

    if (flywheel)
      check(erase == 4'hF && parity == ParNone, $sformatf(
            "track %0d row %0d: TIMEOUT/UNSYNC with ERASE %h PARITY %0d", track, row, erase, parity
            ));
    if (parity == ParOk || parity == ParFail)
      check((^hard) == (parity == ParFail), $sformatf(
            "track %0d row %0d: PARITY %0d for bits of parity %0d", track, row, parity, ^hard));
    // a corrected codeword leaves with even parity
    if (parity == ParCorrected) begin
      check(corrections_ok, $sformatf("track %0d row %0d: PARITY corrected", track, row));
      check(!(^hard), $sformatf("track %0d row %0d: corrected bits of odd parity", track, row));
      corrected[track] = corrected.exists(track) ? corrected[track] + 1 : 1;
    end
    if (parity == ParFail) failed[track] = failed.exists(track) ? failed[track] + 1 : 1;
    if (user[TuOverflow]) begin
      overflow_rows++;
      check(overflow_ok, $sformatf("unexpected OVERFLOW at track %0d row %0d", track, row));
    end
    for (int g = 0; g < 4; g++) if (erase[g]) erased_groups++;

    if (mode[track] == Absent) begin
      fail($sformatf("segment of track %0d row %0d, which must not send", track, row));
      return;
    end
    if (mode[track] == Lenient) return;

    check(row < row_limit[track], $sformatf(
          "track %0d row %0d beyond its %0d rows", track, row, row_limit[track]));
    if (row >= rows[track]) return;
    want = codeword[k];

    if (unsync_need.exists(k))
      check(user[TuUnsync] || user[TuTimeout], $sformatf(
            "track %0d row %0d: erased flywheel segment expected", track, row));
    if (resync_need.exists(k))
      check(user[TuResync], $sformatf("track %0d row %0d: RESYNC expected", track, row));
    if (flywheel) begin
      check(unsync_ok.exists(k), $sformatf(
            "track %0d row %0d: sent with TIMEOUT %0d UNSYNC %0d",
            track,
            row,
            user[TuTimeout],
            user[TuUnsync]
            ));
      return;
    end
    if (!unsync_ok.exists(k))
      check(user[TuSync], $sformatf("track %0d row %0d: SYNC low", track, row));
    check((erase & ~(erase_ok.exists(k) ? erase_ok[k] : 4'h0)) == 4'h0, $sformatf(
          "track %0d row %0d: ERASE %h not expected", track, row, erase));
    if (erase_any.exists(k))
      check((erase & erase_any[k]) != 4'h0, $sformatf(
            "track %0d row %0d: ERASE %h misses groups %h", track, row, erase, erase_any[k]));
    for (int g = 0; g < 4; g++) begin
      if (!erase[g]) begin
        for (int i = 16 * g; i < 16 * g + 16; i++) begin
          checks++;
          if (hard[i] != want[i]) begin
            bit_errors++;
            if (!errors_ok.exists(k)) stray_bit_errors++;
          end
        end
      end
    end
    if (errors_ok.exists(k) || count_bit_errors) return;
    if (hard != want && (erase == 4'h0))
      fail($sformatf("track %0d row %0d: bits %016h, written %016h", track, row, hard, want));
    else if (((hard ^ want) & ~expand(erase)) != 64'h0)
      fail($sformatf(
           "track %0d row %0d: bits %016h, written %016h, erased %h", track, row, hard, want, erase
           ));
    // the formatter can write a codeword of odd parity on purpose
    if (erase == 4'h0)
      check(parity == ((^want) ? ParFail : ParOk), $sformatf(
            "track %0d row %0d: PARITY %0d for a codeword of parity %0d", track, row, parity, ^want
            ));
  endfunction

  static function bit [63:0] expand(bit [3:0] groups);
    bit [63:0] mask;
    for (int i = 0; i < 64; i++) mask[i] = groups[i/16];
    return mask;
  endfunction

  // every strict row arrived once
  function void finish_phase();
    check(beat_count == 0, $sformatf("stream ends inside a segment, at beat %0d", beat_count));
    for (int t = 0; t < num_tracks; t++) begin
      if (mode[t] != Strict) continue;
      for (int r = 0; r < rows[t]; r++)
      if (!optional.exists(key(t, r)) && !missing_ok)
        check(seen.exists(key(t, r)), $sformatf("track %0d row %0d never sent", t, r));
    end
  endfunction

  function bit complete();
    for (int t = 0; t < num_tracks; t++) begin
      if (mode[t] != Strict) continue;
      for (int r = 0; r < rows[t]; r++)
      if (!seen.exists(key(t, r)) && !optional.exists(key(t, r))) return 0;
    end
    return 1;
  endfunction

  // stream cut by a reset
  function void restart_stream();
    beat_count = 0;
    last_row = -1;
    last_track = -1;
    last_overflow = 0;
  endfunction

  // segments of one track, in row order, for comparisons across runs
  function void track_segments(int track, ref bit [63:0] data[$], ref bit [31:0] user[$]);
    data.delete();
    user.delete();
    for (int r = 0; r < 4096; r++) begin
      if (!seen.exists(key(track, r))) continue;
      for (int b = 0; b < 5; b++) begin
        data.push_back(seen_data[key(track, r)*8+b]);
        user.push_back(seen_user[key(track, r)*8+b]);
      end
    end
  endfunction
endclass
