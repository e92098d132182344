// Tests of the acquisition and adaptive loops, included in rft_tb_top

// per-track loop plan
bit loops_on[NT];
int lms_step[NT];
int acq_bits[NT];
int slip_window[NT];
int slip_bound[NT];
int vga_start[NT];
bit vga_search[NT];
real design_pw50[NT];
real start_offset[NT];
real saved_pw50[NT];
int designed_coef[NT][rft_tb_eqdesign::MaxTaps];
// preamble of a track with its loops off, PlainPreamble unless set
int plain_preamble[NT];
int fd_checks;

localparam int LoopPreamble = 256;
localparam int PlainPreamble = 64;
localparam int QualBlocks = 2;
// FLAG_PRE falls exactly on the sync mark's bit 4 (framing chapter), so a
// flywheel from it has no tolerance
localparam int PreMarkTolerance = 0;

function automatic void default_loop_plan(int g);
  loops_on[g] = 1'b0;
  lms_step[g] = 2;
  acq_bits[g] = 96;
  slip_window[g] = 0;
  slip_bound[g] = 0;
  vga_start[g] = 128;
  vga_search[g] = 1'b0;
  design_pw50[g] = 0.0;
  start_offset[g] = 0.0;
  plain_preamble[g] = 0;
endfunction

function automatic void clear_loop_plan();
  for (int g = 0; g < NT; g++) default_loop_plan(g);
endfunction

function automatic int preamble_length(int g);
  if (loops_on[g]) return LoopPreamble;
  return (plain_preamble[g] > 0) ? plain_preamble[g] : PlainPreamble;
endfunction

// Preamble sample magnitude of the nominal channel at the cell centres, in
// interpolant units, which is where the qualifier puts the strobes. It is
// taken through the interpolator, averaged over its phases, as the
// equalizer design is.
function automatic int preamble_amplitude(int g);
  real sum = 0.0;
  for (int m = 0; m < rft_tb_eqdesign::Phases; m++) begin
    real mu = (real'(m) + 0.5) / real'(rft_tb_eqdesign::Phases);
    for (int j = -rft_tb_eqdesign::Span; j <= rft_tb_eqdesign::Span; j++) begin
      int position = ((8 - j) % 4 + 4) % 4;
      sum += ((position < 2) ? 1.0 : -1.0) * chan[g].pulse_interpolated(real'(j) + 0.5, mu);
    end
  end
  if (sum < 0.0) sum = -sum;
  return rft_tb_eqdesign::round(2.0 * sum / real'(rft_tb_eqdesign::Phases));
endfunction

// Offset of the sector against the strobes, in bits, so that acquisition
// starts from a phase error and not from the strobes of the design
function automatic real placement_offset(int g);
  return loops_on[g] ? start_offset[g] : 0.0;
endfunction

// Timing loop gains of the timing recovery chapter for the track's rate
function automatic logic [31:0] itr_loop_value(int g);
  logic [31:0] value = 0;
  int kp_acq = 6, ki_acq = 3, kp_trk = 14, ki_trk = 12;
  if (rate[g] <= 30.0) begin
    kp_acq = 4;
    ki_acq = 1;
    kp_trk = 12;
    ki_trk = 10;
  end else if (rate[g] <= 65.0) begin
    kp_acq = 5;
    ki_acq = 2;
    kp_trk = 13;
    ki_trk = 11;
  end
  value[F_ITR_LOOP_EN] = 1'b1;
  value[F_ITR_KP_ACQ+:ITR_GAIN_W] = ITR_GAIN_W'(kp_acq);
  value[F_ITR_KI_ACQ+:ITR_GAIN_W] = ITR_GAIN_W'(ki_acq);
  value[F_ITR_KP_TRK+:ITR_GAIN_W] = ITR_GAIN_W'(kp_trk);
  value[F_ITR_KI_TRK+:ITR_GAIN_W] = ITR_GAIN_W'(ki_trk);
  return value;
endfunction

// +loops turns every loop on for the tests that do not plan them
function automatic bit loops_everywhere();
  return $test$plusargs("loops");
endfunction

// Called by configure_track around its equalizer design. A track whose
// loops run is designed for strobes at the cell centre, where the
// qualifier puts them, and a detuned track for another PW50.
function automatic void loops_before_design(int g);
  if (loops_everywhere() && !loops_on[g]) begin
    default_loop_plan(g);
    loops_on[g] = 1'b1;
    phase[g] = 0.5;
    start_offset[g] = real'(g % 8) / 8.0 - 0.4375;
  end
  saved_pw50[g] = chan[g].pw50;
  if (loops_on[g] && design_pw50[g] > 0.0) chan[g].pw50 = design_pw50[g];
endfunction

// The LMS holds the main tap fixed, so a track whose loops run gets a
// design with its cursor there
function automatic int design_cursor(int g);
  return loops_on[g] ? FIR_TAPS / 2 : -1;
endfunction

function automatic void loops_after_design(int g, rft_tb_eqdesign result);
  chan[g].pw50 = saved_pw50[g];
  for (int i = 0; i < rft_tb_eqdesign::MaxTaps; i++) designed_coef[g][i] = result.coef[i];
endfunction

// Frames from the slot in which the gain loop steps the VGA code to the
// first slot whose sample was taken with the new code: the update leaves in
// the track's next slot, the AFE applies it two frames after the frame in
// which it arrives, and the front end delays the sample by 5 + d cycles.
function automatic int vga_latency(int g);
  return (g % TRACKS_PER_LANE + 10 + front_end_delay(cycle)) / FRAME_LEN + chan[g].afe_latency;
endfunction

// The gain chapter sets ERR_MIN = 2 where 32 lies between the small and the
// large ideal values of the track's target, such as (40, 1, -34)
function automatic int weak_word_limit(int g);
  int smallest = 1 << 30;
  int largest = 0;
  int ideal;
  for (int b = 0; b < 8; b++) begin
    ideal = (b[0] ? target[g][0] : -target[g][0]) + (b[1] ? target[g][1] : -target[g][1])
        + (b[2] ? target[g][2] : -target[g][2]);
    if (ideal < 0) ideal = -ideal;
    if (ideal != 0 && ideal < smallest) smallest = ideal;
    if (ideal > largest) largest = ideal;
  end
  return (smallest < 32 && largest >= 32) ? 2 : 0;
endfunction

function automatic logic [31:0] agc_loop_value(int g);
  logic [31:0] value = 0;
  value[F_AGC_LOOP_EN] = 1'b1;
  value[F_AGC_SEARCH_EN] = vga_search[g];
  value[F_AGC_ERR_MIN_LSB+:AGC_ERR_MIN_W] = AGC_ERR_MIN_W'(weak_word_limit(g));
  value[F_AGC_ACQ_SHIFT_LSB+:4] = 4'd10;
  value[F_AGC_TRK_SHIFT_LSB+:4] = 4'd12;
  value[F_AGC_VGA_LATENCY_LSB+:4] = 4'(vga_latency(g));
  value[F_AGC_SEARCH_STEP_LSB+:4] = 4'd15;
  value[F_AGC_SEARCH_DWELL_LSB+:8] = 8'd16;
  return value;
endfunction

// Called by configure_track and configure_noise after the track's own set-up
task automatic configure_loops(int g);
  logic [31:0] value;
  if (loops_everywhere()) loops_on[g] = 1'b1;
  if (!loops_on[g]) return;
  apb_write(track_addr(g, R_ITR_LOOP), itr_loop_value(g));

  value = 0;
  value[F_ITR_SLIP_WIN+:ITR_SLIP_WIN_W] = ITR_SLIP_WIN_W'(slip_window[g]);
  value[F_ITR_SLIP_BOUND+:ITR_SLIP_BOUND_W] = ITR_SLIP_BOUND_W'(slip_bound[g]);
  apb_write(track_addr(g, R_ITR_SLIP), value);

  value = 0;
  value[F_PRE_QUAL_EN] = 1'b1;
  value[F_PRE_LEN+:PRE_LEN_W] = PRE_LEN_W'(LoopPreamble);
  value[F_PRE_DET_BLOCKS+:PRE_DET_BLOCKS_W] = PRE_DET_BLOCKS_W'(QualBlocks - 1);
  value[F_PRE_ACQ_LEN+:PRE_ACQ_LEN_W] = PRE_ACQ_LEN_W'(acq_bits[g] / 4);
  value[F_PRE_AMP+:PRE_AMP_W] = PRE_AMP_W'(preamble_amplitude(g));
  apb_write(track_addr(g, R_PRE_CFG), value);

  value = 0;
  value[F_EQ_LMS_EN] = lms_step[g] >= 0;
  value[F_EQ_STEP_LSB+:EQ_STEP_W] = EQ_STEP_W'(lms_step[g] < 0 ? 0 : lms_step[g]);
  apb_write(track_addr(g, R_EQ_CFG), value);

  apb_write(track_addr(g, R_AGC_CFG), {8'h0, 8'(vga_start[g]), 16'h0100});
  apb_write(track_addr(g, R_AGC_LOOP), agc_loop_value(g));
endtask

// The true start of every bit cell of the sector, in frames, for the lock
// measurement of the model, which runs to the sync mark's last bit
task automatic write_truth(int g);
  int fd;
  if (!dump_on || !loops_on[g]) return;
  fd = $fopen($sformatf("%s/truth_t%0d.txt", case_dir, g), "w");
  $fdisplay(fd, "# %0d %0d %0d", run_frame[g], sector[g].preamble_len,
            sector[g].sync_start + sector[g].sync_len);
  foreach (chan[g].cell_start[i]) $fdisplay(fd, "%0d %.6f", i, chan[g].cell_start[i]);
  $fclose(fd);
endtask

// The loop checks of the POST step, one a line. Every test starts the file
// afresh, so that no check of an earlier run in the same folder is left.
function automatic void open_loop_checks();
  if (!dump_on) return;
  fd_checks = $fopen({case_dir, "/loop_checks.txt"}, "w");
endfunction

function automatic void close_loop_checks();
  if (fd_checks != 0) $fclose(fd_checks);
  fd_checks = 0;
endfunction

function automatic void loop_check(string text);
  if (fd_checks != 0) $fdisplay(fd_checks, "%s", text);
endfunction

// true frame of a bit of the sector, and of a codeword bit
function automatic real true_frame(int g, int sector_bit);
  return chan[g].cell_start[sector_bit];
endfunction

function automatic real true_bit_frame(int g, int row, int position);
  return chan[g].cell_start[sector[g].position(row, position)];
endfunction

function automatic void loop_tracks(real bit_rate, int rows);
  rft_tb_rng pick = new(64'(seed) + 4242);
  clear_plan();
  clear_loop_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = bit_rate;
    codewords[g] = rows;
    start_reg[g] = int'(pick.below(65536));
    phase[g] = 0.5;
    loops_on[g] = 1'b1;
    start_offset[g] = pick.uniform() - 0.5;
    chan[g].speed_offset = 0.0;
    chan[g].gain_error_db = 0.0;
  end
endfunction

task automatic check_locked_and_synced();
  for (int g = 0; g < NT; g++) begin
    if (!loops_on[g] || role[g] != RoleData) continue;
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), 32'h1);
    apb_read_check(track_addr(g, R_TRK_STATUS), 32'h1 << F_STATUS_LOCKED,
                   (32'h1 << F_STATUS_LOCKED) | (32'h1 << F_STATUS_ACQUIRING));
  end
endtask

// Lock at +1% on the even tracks and -1% on the odd ones, from a random
// start phase. The lock bit of every track is measured by the POST step.
task automatic test_lock(real bit_rate, real gain_db);
  loop_tracks(bit_rate, 4);
  for (int g = 0; g < NT; g++) begin
    chan[g].speed_offset  = (g % 2 == 0) ? 0.01 : -0.01;
    chan[g].gain_error_db = gain_db;
  end
  loop_check("lock");
  start_phase();
  finish_phase();
  check_locked_and_synced();
endtask

// The VGA code starts 6 dB too high, so that every preamble peak clips, or
// 30 dB too low, so that the preamble reads as a dropout
task automatic test_vga_range(bit high);
  loop_tracks(50.0, 4);
  for (int g = 0; g < NT; g++) begin
    vga_start[g] = high ? 128 + 16 : 128 - 80;
    vga_search[g] = 1'b1;
    dropout_count[g] = 16;
  end
  loop_check("acquire");
  start_phase();
  finish_phase();
  check_locked_and_synced();
  for (int g = 0; g < NT; g++) begin
    logic [31:0] state;
    apb_read(track_addr(g, R_TRK_LOOP_GAIN), state);
    check(high ? state[23:16] < 8'(vga_start[g]) : state[23:16] > 8'(vga_start[g]), $sformatf(
          "track %0d: VGA code %0d after the range search from %0d", g, state[23:16], vga_start[g]
          ));
  end
endtask

// Frozen-loop slip tests. slip_hold_speed: the tape runs 0.1% fast with the
// period register at nominal and a dropout holds the loop for 600 bits, which
// must report a slip and leave the track unsynchronized until a resync mark.
// slip_hold_offset: the register holds the 1% offset and a 60-bit hold must
// report none.
task automatic test_slip_hold(bit speed_case);
  int g = 1;
  int hold_bits = speed_case ? 600 : 60;
  int first_row, last_row, position;
  real dip;
  loop_tracks(50.0, 16);
  for (int t = 0; t < NT; t++) begin
    resync_every[t] = 2;
    slip_bound[t] = 66;
    dropout_count[t] = 16;
  end
  if (speed_case) chan[g].speed_offset = 0.001;
  else rate[g] = 50.0 * 1.01;
  start_phase();
  dip = true_bit_frame(g, 3, 8);
  chan[g].add_dropout(dip, real'(hold_bits) * chan[g].bit_period, 0.97);
  bit_at_frame(g, int'(dip), first_row, position);
  bit_at_frame(g, int'(dip + real'(hold_bits + 100) * chan[g].bit_period), last_row, position);
  sb.allow_errors(g, first_row, last_row);
  if (speed_case) begin
    // The hold reaches half a bit after 497 frozen error words, so the slip
    // falls about 500 bits into the dropout. The rows after it stay
    // unsynchronized until the next resync mark.
    int slip_row, resync_row;
    bit_at_frame(g, int'(dip + 520.0 * chan[g].bit_period), slip_row, position);
    resync_row = (slip_row / resync_every[g] + 1) * resync_every[g];
    sb.allow_unsync(g, first_row, slip_row);
    if (resync_row > slip_row + 1) sb.expect_unsync(g, slip_row + 1, resync_row - 1);
    sb.expect_resync(g, resync_row);
  end
  deadline += 20000;
  finish_phase();
  if (speed_case) begin
    logic [31:0] slips;
    apb_read(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SLIP)), slips);
    check(slips >= 1, $sformatf(
          "track %0d: no slip after a %0d-bit hold 0.1%% off speed", g, hold_bits));
  end else begin
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SLIP)), 32'h0);
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_LOSS_OF_SYNC)), 32'h0);
  end
endtask

// Tape speed ramp during one read at the slope of the timing recovery
// chapter (a relative change of the bit period of 1.8e-5 per bit), from
// from_rate to to_rate in Mb/s. The full ramp goes from 20 to 80 Mb/s.
task automatic test_ramp(real from_rate, real to_rate);
  int  g;
  real slope = 1.8e-5;
  int  bits;
  int  rows;
  bits = int'($ln(to_rate / from_rate) / slope);
  rows = bits / 64 + 4;
  loop_tracks(from_rate, rows);
  for (int t = 0; t < NT; t++) begin
    if (t % TRACKS_PER_LANE != 0) role[t] = RoleOff;
    // both slip tests on, so that a slip is reported and never silent
    slip_window[t] = 8;
    slip_bound[t] = 66;
    chan[t].ramp_start = 400.0;
    chan[t].ramp_len = real'(bits);
    chan[t].ramp_delta = to_rate / from_rate - 1.0;
  end
  // the ramp is a rate ramp; its bit period changes by the factor
  // 1 / (1 + ramp_delta * x), whose relative slope is largest at the start
  g = 0;
  start_phase();
  deadline   = cycle + longint'(real'(rows * 64 + 1000) * chan[g].bit_period * FRAME_LEN);
  max_cycles = deadline + 20000;
  finish_phase();
  for (int t = 0; t < NT; t++) begin
    if (role[t] != RoleData) continue;
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_SLIP)), 32'h0);
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_LOSS_OF_SYNC)), 32'h0);
  end
endtask

// LMS from a detuned start: tracks of odd slot start from a least-squares
// design for a PW50 of 0.3 bit instead of 0.5. The POST step compares their
// error rate after 1,000 bits with that of the even tracks, which start from
// the right design. Each group then compares about 60,000 bits, as
// eq_converge does, because the error counts come in bursts and a shorter
// read cannot resolve a ratio of 1.3.
task automatic test_lms_converge();
  int rows = 480;
  loop_tracks(50.0, rows);
  for (int g = 0; g < NT; g++) if (g % 2 == 1) design_pw50[g] = 0.3;
  sb.count_bit_errors = 1'b1;
  start_phase();
  // the noise rises after the sync mark, so that every track acquires and
  // frames alike and the error rates tell the equalizers apart
  wait_until(cycle_at_frame(true_frame(0, LoopPreamble + 48)));
  for (int g = 0; g < NT; g++) begin
    chan[g].noise = 8.0;
    loop_check($sformatf("lms_rate %0d %0d 1000", g, g % 2));
    loop_check($sformatf("drift %0d", g));
  end
  finish_phase();
  for (int g = 0; g < NT; g++) check_constrained_taps(g);
endtask

// The main tap and the difference of the pair taps never move under LMS
task automatic check_constrained_taps(int g);
  logic [31:0] main, lower, upper;
  int m = FIR_TAPS / 2;
  int seen, written;
  // LMS off first: the pair taps are read in two accesses, and an update
  // between them moves both taps and shows up as a changed difference
  apb_write(track_addr(g, R_EQ_CFG), 32'h0);
  idle(4 * 16);
  apb_read(track_addr(g, R_FIR_COEF_BASE + 12'(4 * m)), main);
  apb_read(track_addr(g, R_FIR_COEF_BASE + 12'(4 * (m - 1))), lower);
  apb_read(track_addr(g, R_FIR_COEF_BASE + 12'(4 * (m + 1))), upper);
  check(main[9:0] == 10'(designed_coef[g][m]), $sformatf(
        "track %0d: main tap %0d after LMS, written %0d", g, $signed(main[9:0]), designed_coef[g][m]
        ));
  seen = int'($signed(lower[9:0])) - int'($signed(upper[9:0]));
  written = designed_coef[g][m-1] - designed_coef[g][m+1];
  check(seen == written, $sformatf(
        "track %0d: pair difference %0d after LMS, written %0d", g, seen, written));
endtask

// A thermal asperity in row 3 of track 1 with every loop running. The loop
// state is read over the register port inside the flagged span and must not
// change there, and the rows after it must be intact.
task automatic test_asperity_loops();
  int  g = 1;
  real start;
  logic [31:0] freq_in, gain_in, coef_in, value;
  loop_tracks(50.0, 8);
  for (int t = 0; t < NT; t++) dc_loop[t] = 1'b1;
  start_phase();
  start = true_bit_frame(g, 3, 20);
  chan[g].add_asperity(start, 70.0, 120.0);
  sb.allow_errors(g, 3, 4);
  wait_until(cycle_at_frame(start + 60.0));
  apb_read(track_addr(g, R_TRK_LOOP_FREQ), freq_in);
  apb_read(track_addr(g, R_TRK_LOOP_GAIN), gain_in);
  apb_read(track_addr(g, R_FIR_COEF_BASE), coef_in);
  for (int i = 0; i < 4; i++) begin
    apb_read(track_addr(g, R_TRK_STATUS), value);
    if (!value[5]) break;
    apb_read_check(track_addr(g, R_TRK_LOOP_FREQ), freq_in);
    apb_read_check(track_addr(g, R_TRK_LOOP_GAIN), gain_in);
    apb_read_check(track_addr(g, R_FIR_COEF_BASE), coef_in);
  end
  finish_phase();
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_TA)), 32'h1);
endtask

// FIR_COEF writes and reads under traffic at 80 Mb/s with LMS on every
// track, at every cycle offset within the frame, so that accesses meet LMS
// updates of the same track and of the others. The POST step checks each
// read against the model's coefficient at the serving slot.
task automatic test_coef_access();
  int fd;
  loop_tracks(80.0, 8);
  start_phase();
  wait_until(cycle_at_frame(true_bit_frame(0, 1, 0)));
  if (dump_on) fd = $fopen({case_dir, "/reads.txt"}, "w");
  for (int i = 0; i < 32; i++) begin
    int g = i % TRACKS_PER_LANE;
    int tap = (i * 3) % FIR_TAPS;
    logic [31:0] data;
    idle(i % 5);
    if (i % 4 == 1 && tap != FIR_TAPS / 2)
      apb_write(track_addr(g, R_FIR_COEF_BASE + 12'(4 * tap)), designed_coef[g][tap] & 32'h3FF);
    else begin
      apb_read(track_addr(g, R_FIR_COEF_BASE + 12'(4 * tap)), data);
      if (dump_on) $fdisplay(fd, "%0d %05h %08h", write_effect_cycle(), paddr, data);
    end
  end
  if (dump_on) $fclose(fd);
  loop_check("reads");
  finish_phase();
endtask

// Offset in bits by which a track's flywheeled rows sit ahead of the written
// codewords, found by matching the rows' hard bits against the sector at
// every shift within a row of the expected one. Returns the share of
// matching bits at the best shift.
function automatic real flywheel_offset(int g, int expected, output int offset);
  bit [63:0] data[$];
  bit [31:0] user[$];
  int best = -1;
  int compared = 0;
  offset = 0;
  sb.track_segments(g, data, user);
  for (int shift = expected - 64; shift <= expected + 64; shift++) begin
    int agree = 0;
    int total = 0;
    for (int s = 0; s < data.size() / 5; s++) begin
      int row = int'(user[5*s][rft_tb_scoreboard::TuRowLsb+:12]);
      for (int i = 0; i < 64; i++) begin
        int position = sector[g].position(row, i) - shift;
        if (position < 0 || position >= sector[g].bits.size()) continue;
        total++;
        if (data[5*s][i] == sector[g].bits[position]) agree++;
      end
    end
    if (agree > best) begin
      best = agree;
      compared = total;
      offset = shift;
    end
  end
  return (compared > 0) ? real'(best) / real'(compared) : 0.0;
endfunction

// Every track misses its sync mark and flywheels from FLAG_PRE. With
// SYNC_CFG.WINDOW = LEN_S (the default) its rows must sit exactly on the
// written codewords. A wider window (+sync_window=N) counts from FLAG_PRE
// too, as long as the window has not closed before the mark, and the rows
// must then sit N - LEN_S bits late. Track 0 reads a clean preamble, track 1
// starts with its VGA code 6 dB high and steps it in the search, track 2 has
// a dropout over the first 80 bits of its preamble, and track 3 starts with
// its VGA code 9 dB low, so that the zero-gain start lands above the gain
// window and the loop steps the code during acquisition.
task automatic test_flywheel_pre(real bit_rate);
  int window;
  int late;
  int search_track = 1;
  int dip_track = 2;
  int weak_track = 3;
  if (!$value$plusargs("sync_window=%d", window)) window = 32;
  late = window - 32;
  loop_tracks(bit_rate, 4 + (late + 63) / 64);
  for (int g = 0; g < NT; g++) begin
    chan[g].speed_offset = (g % 2 == 0) ? 0.01 : -0.01;
    corrupt_sync[g] = 1'b1;
    sync_window[g] = window;
    dropout_count[g] = 16;
  end
  check(NT >= 4, "flywheel_pre needs four tracks");
  if (NT < 4) return;
  vga_start[search_track] = 128 + 16;
  vga_search[search_track] = 1'b1;
  vga_start[weak_track] = 128 - 24;
  // The dropout must be in place before the preamble reaches the ADC, so it
  // is added as soon as the track's sector is placed. A clocked poll stands
  // in for a wait statement, whose trigger Verilator evaluates without the
  // task's frame and stops on a null pointer.
  fork
    begin
      while (sectors_done[dip_track] == 0) @(posedge clk);
      chan[dip_track].add_dropout(true_frame(dip_track, 0) - 2.0, 80.0 * chan[dip_track].bit_period,
                                  0.97);
    end
  join_none
  start_phase();
  for (int g = 0; g < NT; g++) sb.expect_unsync(g, 0, codewords[g] - 1);
  finish_phase();
  for (int g = 0; g < NT; g++) begin
    int  offset;
    real agree = flywheel_offset(g, -late, offset);
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), 32'h1);
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), 32'h0);
    $display(
        "flywheel: track %0d rows sit %0d bits ahead of the sector, %0d expected (%.3f of the bits agree)",
        g, offset, -late, agree);
    check(agree >= 0.95, $sformatf(
          "track %0d: flywheeled rows match the sector at no shift (best %.3f)", g, agree));
    check(offset >= -late - PreMarkTolerance && offset <= -late + PreMarkTolerance, $sformatf(
          "track %0d: flywheeled rows %0d bits ahead, expected %0d with tolerance %0d",
          g,
          offset,
          -late,
          PreMarkTolerance
          ));
  end
endtask

// dispatch of the loop tests, 1 when the name was one of them
task automatic run_loop_test(string name, real plus_rate, output bit found);
  real gain_db;
  found = 1'b1;
  if (!$value$plusargs("gain_db=%f", gain_db)) gain_db = 0.0;
  case (name)
    "lock": test_lock(plus_rate, gain_db);
    "vga_range_high": test_vga_range(1'b1);
    "vga_range_low": test_vga_range(1'b0);
    "slip_hold_speed": test_slip_hold(1'b1);
    "slip_hold_offset": test_slip_hold(1'b0);
    "ramp": test_ramp(plus_rate, 80.0);
    "lms_converge": test_lms_converge();
    "asperity_loops": test_asperity_loops();
    "coef_access": test_coef_access();
    "flywheel_pre": test_flywheel_pre(plus_rate);
    default: found = 1'b0;
  endcase
endtask
