// Event counters driven to saturation, included in rft_tb_top

localparam int CountFull = (1 << TRK_CNT_W) - 1;

// A long sector pushed at once would keep thousands of transitions in reach
// of the media model, which sums over all of them for every sample, so the
// feeder puts each bit on the tape about 64 samples ahead of its time.
localparam int MediaLead = 64;

bit media_queue[NT][$];
bit media_feeding;
rft_tb_sector planned[NT];

task automatic run_saturate_test(output bit known);
  known = 1'b1;
  case (test_name)
    "saturate_front": test_saturate_front();
    "saturate_frame": test_saturate_frame();
    "saturate_sync": test_saturate_sync();
    "saturate_overflow": test_saturate_overflow();
    "saturate_underrun": test_saturate_underrun();
    "saturate_singular": test_saturate_singular();
    default: known = 1'b0;
  endcase
endtask

// media feeder
task automatic feed_media();
  forever begin
    for (int g = 0; g < NT; g++) begin
      while (media_queue[g].size() > 0 && chan[g].grid_pos < real'(current_frame() + MediaLead))
      chan[g].push_bit(media_queue[g].pop_front());
    end
    idle(16);
  end
endtask

task automatic start_feeding();
  if (media_feeding) return;
  media_feeding = 1'b1;
  fork
    feed_media();
  join_none
endtask

// counter checks
task automatic check_count(int g, int code, int expected);
  apb_read_check(count_addr(g, code), expected);
endtask

// At 0xFF with its status bit set, then cleared by a write. The caller
// makes sure that no event of the code is on its way.
task automatic check_full_and_clear(int g, int code);
  apb_read_check(count_addr(g, code), CountFull);
  apb_read_check(track_addr(g, R_TRK_IRQ_STATUS), 32'h1 << code, 32'h1 << code);
  apb_write(count_addr(g, code), 32'h0);
  apb_read_check(count_addr(g, code), 32'h0);
endtask

// Sector of many rows with a mark before every codeword. Every codeword can
// be given odd parity, and every second mark (those before rows 2, 4, 6 and
// on) can be corrupted beyond any tolerance.
function automatic rft_tb_sector long_sector(int g, int rows, bit [31:0] mark, bit odd_rows,
                                             bit drop_marks);
  rft_tb_rng    payload = new(64'(seed) * 31 + 64'(g) * 1009 + 64'(sectors_done[g]));
  rft_tb_sector built = new();
  built.codewords = rows;
  built.resync_every = (mark != 0) ? 1 : 0;
  built.resync_pattern = mark;
  built.resync_len = 32;
  built.preamble_len = preamble_length(g);
  built.train_len = train_len[g];
  built.build(payload);
  if (odd_rows) begin
    for (int r = 0; r < rows; r++) begin
      built.words[r][63] = !built.words[r][63];
      built.bits[built.word_start[r]+63] = !built.bits[built.word_start[r]+63];
    end
  end
  if (drop_marks)
    for (int i = 1; i < built.resync_start.size(); i += 2) built.corrupt(built.resync_start[i], 32);
  return built;
endfunction

// Configure every data track as start_phase() does. The caller may then
// change registers before run_planned() enables the tracks.
task automatic configure_planned();
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (enabled_now[g]) apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    enabled_now[g] = 1'b0;
  end
  for (int g = 0; g < NT; g++) if (role[g] == RoleData) configure_track(g);
endtask

// Enable every data track, put its planned sector on the media and set the
// deadline of the phase
task automatic run_planned();
  longint limit;
  start_feeding();
  for (int g = 0; g < NT; g++) begin
    real strobe0;
    if (role[g] != RoleData) continue;
    enable_track(g);
    strobe0 = real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0;
    first_cell[g] = FirstCell + skew_bits[g];
    sector[g] = planned[g];
    chan[g].start_grid(run_frame[g], strobe0 + (real'(first_cell[g]) - phase[g] + placement_offset(g
                       )) * chan[g].bit_period,
                       64'(seed) * 7 + 64'(g) * 104729 + 64'(sectors_done[g]));
    media_queue[g] = planned[g].bits;
    sb.expect_sector(g, planned[g].words);
    sectors_done[g]++;
  end
  cover_phase();

  limit = cycle + 400;
  for (int g = 0; g < NT; g++) begin
    if (role[g] != RoleData) continue;
    while (!run_seen[g] && cycle < limit) @(posedge clk);
    check(run_seen[g], $sformatf("track %0d sends no front-end word after it was enabled", g));
  end
  deadline = cycle;
  for (int g = 0; g < NT; g++) begin
    longint done;
    if (role[g] != RoleData) continue;
    done = decision_cycle(g, first_cell[g] + sector[g].bits.size());
    if (done > deadline) deadline = done;
  end
  deadline += 4000;
endtask

// Front-end and timing events on four quiet tracks at once: track 0 sees a
// baseline step of 80 codes in every period of 48 frames (TA), track 1 a
// 60-code sine that stops for half of each period (DROPOUT), track 2 a
// forced slip in each period (SLIP), and track 3 a tone search window of one
// block that closes every 16 interpolants (SYNC_MISS). Then the AFE stream
// slips by one cycle every 8 frames, a frame error on every enabled track.
task automatic test_saturate_front();
  int ta = 0;
  int faded = 1;
  int slipping = 2;
  int searching = 3;
  int period = 48;
  int pulses = 280;
  int first;
  logic [31:0] count;
  check(NT >= 4, "the front-end saturation test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    rate[g] = 80.0;
    period_reg[g] = 128 * rft_tb_eqdesign::round(SampleRate / rate[g] * 16384.0);
    chan[g].bit_period = real'(period_reg[g]) / 2097152.0;
    start_reg[g] = 0;
    apb_write(track_addr(g, R_TRK_BIT_PERIOD), period_reg[g]);
    // DO_THRESH 0 turns the dropout detector off, except on its own track,
    // where an envelope filter of 2^-2 and DO_COUNT 8 keep each dip short
    apb_write(track_addr(g, R_FE_DROPOUT), (g == faded) ? 32'h0002_0808 : 32'h0004_2000);
  end
  apb_write(track_addr(ta, R_FE_TA), 32'h0002_2030);
  apb_write(track_addr(searching, R_PRE_CFG), (64 << 4) | 1);
  apb_write(track_addr(searching, R_PRE_SEARCH), 32'h1);
  chan[faded].wander_period = 16.0;
  chan[faded].wander_amp = 60.0;
  for (int g = 0; g < NT; g++) enable_track(g);
  idle(400);

  first = current_frame() + 4;
  for (int k = 0; k < pulses + 2; k++) begin
    wait_until(cycle_at_frame(real'(first + k * period)));
    if (k == 20) begin
      real interpolants = (real'(current_frame() - run_frame[searching]) - 1.0)
          / chan[searching].bit_period;
      int windows = int'($floor(interpolants / 16.0));
      apb_read(count_addr(searching, EVT_SYNC_MISS), count);
      check(int'(count) >= windows - 2 && int'(count) <= windows, $sformatf(
            "SYNC_MISS %0d after %0d search windows", count, windows));
    end
    if (k == 100 || k == pulses) begin
      int expected = (k == 100) ? 100 : CountFull;
      check_count(ta, EVT_TA, expected);
      check_count(faded, EVT_DROPOUT, expected);
      check_count(slipping, EVT_SLIP, expected);
      check_count(searching, EVT_SYNC_MISS, CountFull);
    end
    if (k == pulses) begin
      // stop the windows, then clear and count two more periods
      apb_write(track_addr(searching, R_PRE_SEARCH), 32'h0);
      idle(16);
      check_full_and_clear(ta, EVT_TA);
      check_full_and_clear(faded, EVT_DROPOUT);
      check_full_and_clear(slipping, EVT_SLIP);
      check_full_and_clear(searching, EVT_SYNC_MISS);
      first = current_frame() + 2 - (k * period);
      wait_until(cycle_at_frame(real'(first + k * period)));
    end
    chan[ta].dc = 80.0;
    chan[faded].wander_amp = 60.0;
    // Two writes are five cycles apart, so a first step that takes effect in
    // the very cycle of the track's word would leave a frame between them.
    while (itr_input_cycle(slipping, cycle + 3) == cycle + 3) @(posedge clk);
    force_slip(slipping);
    wait_until(cycle_at_frame(real'(first + k * period + period / 2)));
    chan[ta].dc = 0.0;
    chan[faded].wander_amp = 0.0;
  end
  wait_until(cycle_at_frame(real'(first + (pulses + 2) * period)));
  chan[faded].wander_amp = 60.0;
  check_count(ta, EVT_TA, 2);
  check_count(faded, EVT_DROPOUT, 2);
  check_count(slipping, EVT_SLIP, 2);
  check_count(searching, EVT_SYNC_MISS, 0);

  // the marker one slot late again and again
  for (int step = 0; step < 300; step++) begin
    if (step == 100) for (int g = 0; g < NT; g++) check_count(g, EVT_FRAME_ERR, 100);
    if (step == 0) begin
      shift_from   = cycle + 10;
      shift_cycles = 1;
    end else begin
      shift_cycles++;
    end
    idle(8 * FRAME_LEN);
  end
  idle(40);
  for (int g = 0; g < NT; g++) check_full_and_clear(g, EVT_FRAME_ERR);
endtask

// One sector of 514 codewords at 80 Mb/s, a 32-bit resync mark before every
// codeword and every codeword of odd parity, with the post-processor on and
// its single-error events at the highest threshold. Track 0 finds every
// mark. Track 1 searches for the inverted mark at the expected position
// only, so it misses every mark, and with N = 0 it never loses sync. Track
// 2 finds every mark before an odd row and misses the others, and with N =
// 1 each miss is a loss of sync. Track 3 starts 40 bits late with a skew
// limit of 8, so every one of its segments is dropped as late.
localparam int LongRows = 514;

task automatic test_saturate_frame();
  int found = 0;
  int wrong = 1;
  int lossy = 2;
  int late = 3;
  int corrections = 0;
  logic [31:0] count;
  check(NT >= 4, "the framing saturation test needs four tracks");
  if (NT < 4) return;
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE), 32'h1_01_01);
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'h4), 32'h1_00_01);
  apb_write(global_addr(R_GLB_PPP_CFG), (1 << 16) | (3 << 8) | 255);
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h8);
  clear_plan();
  sb.count_bit_errors = 1'b1;
  sb.corrections_ok   = 1'b1;
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 80.0;
    codewords[t] = LongRows;
    resync_every[t] = 1;
    start_reg[t] = (t * 3571) % 65536;
  end
  loss_count[wrong] = 0;
  loss_count[lossy] = 1;
  skew_bits[late]   = 40;
  configure_planned();
  for (int t = 0; t < NT; t++) begin
    // half-width 0 while found, so no data next to a mark is searched
    apb_write(track_addr(t, R_RESYNC_PATTERN), (t == wrong) ? ~SyncPattern : SyncPattern);
    apb_write(track_addr(t, R_RESYNC_CFG), {12'd0, 4'd1, 2'b0, 6'd1, 2'b0, 6'd32});
    planned[t] = long_sector(t, LongRows, SyncPattern, 1'b1, t == lossy);
  end
  run_planned();
  for (int r = 2; r < LongRows; r += 2) begin
    sb.expect_unsync(lossy, r, r);
    if (r + 1 < LongRows) sb.expect_resync(lossy, r + 1);
  end
  sb.allow_unsync(late, 0, LongRows - 1);
  $display("saturate_frame: target of track %0d is %0d %0d %0d", found, target[found][0],
           target[found][1], target[found][2]);

  // counting before saturation, and held at 0xFF after it
  wait_until(codeword_cycle(found, 100, 0));
  check_count(found, EVT_RESYNC_FOUND, 100);
  check_count(wrong, EVT_RESYNC_MISS, 100);
  check_count(lossy, EVT_RESYNC_FOUND, 50);
  check_count(lossy, EVT_RESYNC_MISS, 50);
  check_count(lossy, EVT_LOSS_OF_SYNC, 50);
  wait_until(codeword_cycle(found, 300, 0));
  check_count(found, EVT_RESYNC_FOUND, CountFull);
  check_count(wrong, EVT_RESYNC_MISS, CountFull);
  finish_phase();

  for (int t = 0; t < NT; t++) corrections += sb.corrected.exists(t) ? sb.corrected[t] : 0;
  for (int t = 0; t < late; t++) begin
    int fixed = sb.corrected.exists(t) ? sb.corrected[t] : 0;
    int left = sb.failed.exists(t) ? sb.failed[t] : 0;
    check_count(t, EVT_CORRECTED, (fixed > CountFull) ? CountFull : fixed);
    check_count(t, EVT_PARITY_FAIL, (fixed + left > CountFull) ? CountFull : fixed + left);
    $display("saturate_frame: track %0d, %0d corrected and %0d failed codewords", t, fixed, left);
  end
  // every codeword was written with one wrong bit, and a corrected one has
  // exactly one decision flipped
  check(
      sb.bit_errors == corrections, $sformatf(
      "%0d bits differ from the written codewords after %0d corrections", sb.bit_errors, corrections
      ));
  check(sb.timeouts >= CountFull, $sformatf(
        "only %0d segments of the late track timed out", sb.timeouts));
  check_count(found, EVT_RESYNC_MISS, 0);
  check_count(found, EVT_LOSS_OF_SYNC, 0);
  check_count(wrong, EVT_RESYNC_FOUND, 0);
  check_count(wrong, EVT_LOSS_OF_SYNC, 0);
  check_full_and_clear(found, EVT_RESYNC_FOUND);
  check_full_and_clear(found, EVT_PARITY_FAIL);
  check_full_and_clear(found, EVT_CORRECTED);
  check_full_and_clear(wrong, EVT_RESYNC_MISS);
  check_full_and_clear(lossy, EVT_RESYNC_FOUND);
  check_full_and_clear(lossy, EVT_RESYNC_MISS);
  check_full_and_clear(lossy, EVT_LOSS_OF_SYNC);
  check_full_and_clear(late, EVT_LATE_DROP);
  for (int t = 0; t < late; t++) apb_read_check(count_addr(t, EVT_LATE_DROP), 32'h0);
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h40);
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
endtask

// Sectors of no codeword, so that the track goes back to IDLE right after
// its sync mark: the tone, then 262 sync marks 48 bits apart, with a
// SECTOR_ARM between each mark and the next. Nothing may reach the stream.
localparam int SyncMarks = 262;
localparam int SyncGap = 48;

task automatic test_saturate_sync();
  longint arm_at;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 80.0;
    codewords[t] = 0;
    start_reg[t] = (t * 7177) % 65536;
  end
  configure_planned();
  for (int t = 0; t < NT; t++) begin
    rft_tb_sector marks = new();
    marks.bits.delete();
    for (int i = 0; i < 64; i++) marks.bits.push_back(marks.preamble_word[3-i%4]);
    for (int k = 0; k < SyncMarks; k++) begin
      marks.push_mark(SyncPattern, 32);
      for (int i = 0; i < SyncGap; i++) marks.bits.push_back(marks.preamble_word[3-i%4]);
    end
    planned[t] = marks;
  end
  run_planned();
  sb.new_phase();

  for (int k = 1; k <= SyncMarks; k++) begin
    // the last decision of mark k - 1 has left the detector, and mark k
    // starts 44 bits later
    arm_at = 0;
    for (int t = 0; t < NT; t++) begin
      longint done = decision_cycle(t, first_cell[t] + 64 + (k - 1) * (32 + SyncGap) + 32 + 4);
      if (done > arm_at) arm_at = done;
    end
    wait_until(arm_at);
    if (k == 100 || k == SyncMarks - 4)
      for (int t = 0; t < NT; t++) check_count(t, EVT_SYNC_FOUND, (k == 100) ? k : CountFull);
    if (k == SyncMarks) break;
    for (int t = 0; t < NT; t++)
    apb_write(track_addr(t, R_TRK_CTRL), run_ctrl(t) | (1 << F_CTRL_SECTOR_ARM));
  end
  idle(400);
  for (int t = 0; t < NT; t++) check_full_and_clear(t, EVT_SYNC_FOUND);
  sb.finish_phase();
  check(sb.segments == 0, $sformatf("%0d segments from sectors without codewords", sb.segments));
endtask

// A sector of 270 codewords at 60 Mb/s under a stall of the whole stream. Track 0 runs
// 60 bits ahead of the others, so its ring is the one that fills, and each
// row that it adds forces a discard. Rows are whole, cut after a prefix or
// discarded, and OVERFLOW flags the next row sent after each.
localparam int StallRows = 270;

task automatic test_saturate_overflow();
  int          discarded = 0;
  int          cut = 0;
  bit          flag_due = 1'b0;
  logic [31:0] count;
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 60.0;
    codewords[g] = StallRows;
    skew_bits[g] = (g == 0) ? 0 : 60;
    start_reg[g] = (g * 2713) % 65536;
  end
  ready_mode = ReadyPeriodic;
  ready_period = 1 << 30;
  ready_low_cycles = 1 << 30;
  configure_planned();
  for (int g = 0; g < NT; g++) planned[g] = long_sector(g, StallRows, 32'h0, 1'b0, 1'b0);
  run_planned();
  sb.overflow_ok = 1'b1;
  sb.missing_ok  = 1'b1;

  wait_until(codeword_cycle(0, StallRows / 2, 0));
  apb_read(count_addr(0, EVT_OVERFLOW), count);
  check(count > 0 && count < CountFull, $sformatf("OVERFLOW %0d in the middle of the stall", count
        ));
  wait_until(codeword_cycle(1, StallRows - 1, 63));
  check(m_axis_tvalid, "no row waits on the stalled stream");
  ready_mode = ReadyAlways;
  while (!last_rows_sent() && cycle < deadline) @(posedge clk);
  check(last_rows_sent(), $sformatf("last rows not sent by cycle %0d", cycle));
  idle(600);
  sb.finish_phase();

  for (int r = 0; r < StallRows; r++) begin
    int present = 0;
    bit prefix = 1'b1;
    bit flagged = 1'b0;
    for (int g = 0; g < NT; g++) begin
      int k = rft_tb_scoreboard::key(g, r);
      if (!sb.seen.exists(k)) continue;
      present++;
      if (present != g + 1) prefix = 1'b0;
      flagged |= sb.seen_user[k*8][rft_tb_scoreboard::TuOverflow];
    end
    if (present == 0) begin
      discarded++;
      flag_due = 1'b1;
      continue;
    end
    check(prefix, $sformatf("row %0d sent with %0d tracks that are not the first ones", r, present
          ));
    check(flagged == flag_due, $sformatf("row %0d: OVERFLOW %0d, expected %0d", r, flagged, flag_due
          ));
    flag_due = present < NT;
    if (present < NT) cut++;
  end
  $display("saturate_overflow: %0d rows discarded and %0d cut", discarded, cut);
  check(discarded + cut > CountFull, $sformatf(
        "only %0d rows discarded and %0d cut under the stall", discarded, cut));
  check_full_and_clear(0, EVT_OVERFLOW);
  for (int g = 0; g < NT; g++) apb_read_check(count_addr(g, EVT_LATE_DROP), 32'h0);
endtask

// Write streams of one byte with TLAST, so that every codeword of the sector
// is padded: first a sector of five codewords, counted exactly, then one of
// 262 on every track
task automatic test_saturate_underrun();
  int lengths[2] = '{5, 262};
  write_init();
  foreach (lengths[i]) begin
    clear_plan();
    clear_write_plan();
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = 80.0;
      codewords[t] = lengths[i];
      start_reg[t] = (t * 1559) % 65536;
      write_bytes[t] = 1;
      if (write_en_now[t]) write_enable(t, 1'b0);
    end
    write_phase(0);
    for (int t = 0; t < NT; t++) begin
      check_written(t);
      if (i == 0) begin
        check_count(t, EVT_UNDERRUN, lengths[i]);
        apb_write(count_addr(t, EVT_UNDERRUN), 32'h0);
      end else begin
        check_full_and_clear(t, EVT_UNDERRUN);
      end
    end
  end
endtask

// A sector of 240 codewords at 70 Mb/s on tracks that decide with the
// parameter store, and the engine on. Once row 1 has begun, DET_TARGET
// becomes (127, 127, 0), as in stat_singular_l1, so that every residual
// whose ideal sample is +-254 is clipped, and the media goes quiet, as in
// stat_singular_l1. Contexts whose residual has no variance are singular.
// The engine's event port is watched on its own, and each counter must
// follow it, on at least one track to 0xFF.
localparam int SingularRows = 240;

task automatic test_saturate_singular();
  logic [31:0] count;
  int earlier;
  int most;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b0;
  fork
    stat_monitor();
  join_none
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    role[g] = RoleData;
    rate[g] = 70.0;
    euclid[g] = 1'b0;
    codewords[g] = SingularRows;
    // the engine learns only from a training burst on
    train_len[g] = 512;
    start_reg[g] = (g * 4093) % 65536;
  end
  configure_planned();
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    // no dropout on the quiet media, whose FREEZE would stop the updates
    apb_write(track_addr(g, R_FE_DROPOUT), 32'h0004_2000);
    stat_start(g, 1'b0, 6, StatMinCount);
    planned[g] = long_sector(g, SingularRows, 32'h0, 1'b0, 1'b0);
  end
  run_planned();
  // the detector follows the new target, so the decisions are counted
  // rather than compared
  sb.count_bit_errors = 1'b1;
  wait_until(codeword_cycle(0, 1, 0));
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    apb_write(track_addr(g, R_DET_TARGET), 32'h0000_7F7F);
    media_queue[g].delete();
  end

  // A count read while the engine runs lies between the events seen before
  // and after the read. The tracks raise SINGULAR at very different rates
  // here, so the run goes on until the first one passes 0xFF.
  most = 0;
  while (most <= CountFull + 20 && cycle < deadline) begin
    idle(112);
    foreach (stat_singular[g])
    if (g < TRACKS_PER_LANE && stat_singular[g] > most) most = stat_singular[g];
  end
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    earlier = stat_singular[g];
    apb_read(count_addr(g, EVT_SINGULAR), count);
    check(
        int'(count) + 1 >= ((earlier > CountFull) ? CountFull + 1 : earlier)
          && int'(count) <= ((stat_singular[g] > CountFull) ? CountFull : stat_singular[g]),
        $sformatf(
        "track %0d: SINGULAR %0d with %0d to %0d events raised", g, count, earlier, stat_singular[g]
        ));
  end
  finish_phase();
  for (int g = 0; g < TRACKS_PER_LANE; g++) apb_write(track_addr(g, R_STAT_CFG), 32'h0);
  idle(400);
  for (int g = 0; g < TRACKS_PER_LANE; g++)
    $display("saturate_singular: track %0d raised %0d SINGULAR events", g, stat_singular[g]);
  check(most > CountFull, $sformatf("at most %0d SINGULAR events on a track", most));
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    if (stat_singular[g] > CountFull) check_full_and_clear(g, EVT_SINGULAR);
    else check_count(g, EVT_SINGULAR, stat_singular[g]);
  end
endtask
