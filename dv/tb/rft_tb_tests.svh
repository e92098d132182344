// Test scenarios, included in rft_tb_top

localparam int RoleOff = 0;
localparam int RoleData = 1;
localparam int RoleNoise = 2;

localparam real SampleRate = 1000.0 / 12.0;
localparam int TargetMain = 40;
localparam int ReleaseSteps = 104;
localparam int FirstCell = 8;

// per-track plan of the current phase
int role[NT];
real rate[NT];
int skew_bits[NT];
int codewords[NT];
int train_len[NT];
int period_reg[NT];
int start_reg[NT];
real phase[NT];
int det_delay[NT];
int target[NT][3];
bit euclid[NT];
bit dc_loop[NT];
int sync_window[NT];
int resync_every[NT];
int resync_len[NT];
bit enabled_now[NT];
bit window_auto[NT];
int window_early[NT];
int dropout_count[NT];
int loss_count[NT];
int odd_parity_row[NT];
bit corrupt_sync[NT];
int sync_errors[NT];
bit [31:0] resync_flips[NT];
bit run_watch[NT];
bit run_seen[NT];
int run_frame[NT];
longint run_fe_cycle[NT];
int first_cell[NT];
int sectors_done[NT];
rft_tb_sector sector[NT];
longint deadline;

localparam logic [31:0] SyncPattern = 32'hB4D2_8E5A;
localparam logic [31:0] ResyncPattern = 32'h0000_E8B3;
localparam int ResyncLen = 16;
// Longer resync marks take the low bits of this word, whose low 16 bits are
// ResyncPattern. Its 24- and 32-bit marks differ from themselves shifted by
// up to 8 bits in at least 9 and 13 places.
localparam logic [31:0] ResyncLongPattern = 32'hDB8D_E8B3;

// cycle of the AFE's sample stream that the ADC port carries in a cycle
function automatic longint stream_cycle(longint port_cycle);
  return (port_cycle >= shift_from) ? port_cycle - shift_cycles : port_cycle;
endfunction

function automatic int position_of(longint at_cycle);
  int position = int'(at_cycle % FRAME_LEN);
  return (position < 0) ? position + FRAME_LEN : position;
endfunction

function automatic int frame_of(longint at_cycle);
  return int'((at_cycle - position_of(at_cycle)) / FRAME_LEN);
endfunction

function automatic int current_frame();
  return frame_of(cycle);
endfunction

// common set-up of a run
task automatic init_test();
  sb = new(NT);
  ready_rng = new(64'(seed) * 7919 + 13);
  for (int g = 0; g < NT; g++) begin
    chan[g] = new(g, 64'(seed) * 1_000_003 + 64'(g));
    role[g] = RoleOff;
    rate[g] = 50.0;
    skew_bits[g] = 0;
    codewords[g] = 4;
    train_len[g] = 0;
    start_reg[g] = 0;
    phase[g] = 0.0;
    euclid[g] = 1'b1;
    dc_loop[g] = 1'b0;
    sync_window[g] = 0;
    resync_every[g] = 0;
    resync_len[g] = ResyncLen;
    sectors_done[g] = 0;
    afe_updates[g] = 0;
    enabled_now[g] = 1'b0;
  end
  origin = 64'h7FFF_FFFF_FFFF;
  edges = 0;
  reset_release = 0;
  shift_from = 64'h7FFF_FFFF_FFFF;
  shift_cycles = 0;
  ready_mode = ReadyAlways;
  ready_low_permille = 0;
  ready_period = 10;
  ready_low_cycles = 0;
  errors = 0;
  checks = 0;
  out_beats = 0;
  rst_n = 1'b0;
  in_reset = 1'b1;
  apb = new(apb_bus, DriveDelay);
  m_axis_tready = 1'b1;
  wr_tdata = '0;
  wr_tvalid = '0;
  wr_tlast = '0;
  adc_sample = '0;
  adc_frame = '0;
  init_servo();
endtask

function automatic void clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleOff;
    run_watch[g] = 1'b0;
    run_seen[g] = 1'b0;
    window_auto[g] = 1'b0;
    window_early[g] = 0;
    dropout_count[g] = 255;
    loss_count[g] = 4;
    odd_parity_row[g] = -1;
    corrupt_sync[g] = 1'b0;
    sync_errors[g] = 0;
    resync_flips[g] = 0;
  end
  for (int g = 0; g < 32; g++) decision_log[g].delete();
endfunction

// resync mark of a track, in the low resync_len bits
function automatic logic [31:0] resync_word(int g);
  logic [31:0] mask = (resync_len[g] >= 32) ? 32'hFFFF_FFFF : (32'h1 << resync_len[g]) - 32'h1;
  return ((resync_len[g] > ResyncLen) ? ResyncLongPattern : ResyncPattern) & mask;
endfunction

// RESYNC_CFG of a track: window half-width 8, its M and TOL 1, its mark length
function automatic logic [31:0] resync_cfg_word(int g);
  return {12'd8, 4'(resync_every[g]), 2'b0, 6'd1, 2'b0, 6'(resync_len[g])};
endfunction

// media of a data track, and its equalizer and target
task automatic configure_track(int g);
  rft_tb_eqdesign        eq_design = new();
  real                   pulse             [][];
  logic           [31:0] ctrl;
  // a multiple of 128, so that a phase step of one bit is exact
  period_reg[g] = 128 * rft_tb_eqdesign::round(SampleRate / rate[g] * 16384.0);
  chan[g].bit_period = real'(period_reg[g]) / 2097152.0;
  chan[g].afe_latency = 2;

  // high SNR, with every kind of transition noise present
  chan[g].noise = 1.0;
  chan[g].jitter = 0.02;
  chan[g].jitter_close = 0.01;
  chan[g].width_noise = 0.02;
  loops_before_design(g);

  pulse = new[rft_tb_eqdesign::Phases];
  foreach (pulse[m]) begin
    real mu = (real'(m) + 0.5) / real'(rft_tb_eqdesign::Phases);
    pulse[m] = new[2 * rft_tb_eqdesign::Span + 1];
    foreach (pulse[m][j])
    pulse[m][j] = chan[g].pulse_interpolated(real'(j - rft_tb_eqdesign::Span) + phase[g], mu);
  end
  eq_design.solve_for(pulse, FIR_TAPS, TargetMain, 0.003 * chan[g].amp * chan[g].amp, design_cursor(
                      g));
  det_delay[g] = eq_design.delay;
  target[g] = eq_design.target;
  loops_after_design(g, eq_design);

  // a window that ends on the sync mark's last decision, counted from arming
  if (window_auto[g]) begin
    rft_tb_sector layout = new();
    sync_window[g] = FirstCell + skew_bits[g] + layout.preamble_len + layout.sync_len
        + det_delay[g] - window_early[g];
  end

  apb_write(track_addr(g, R_TRK_BIT_PERIOD), period_reg[g]);
  apb_write(track_addr(g, R_TRK_START_PHASE), start_reg[g]);
  for (int i = 0; i < FIR_TAPS; i++)
    apb_write(track_addr(g, R_FIR_COEF_BASE + 12'(4 * i)), eq_design.coef[i] & 32'h3FF);
  apb_write(track_addr(g, R_DET_TARGET), {8'h0, 8'(target[g][2]), 8'(target[g][1]), 8'(target[g][0])
            });
  // weight 1/4, so that no Euclidean metric saturates
  apb_write(track_addr(g, R_DET_CFG), 32'h0000_0582);
  apb_write(track_addr(g, R_SYNC_PATTERN), SyncPattern);
  apb_write(track_addr(g, R_SYNC_CFG), {12'(sync_window[g]), 4'h0, 2'b0, 6'd2, 2'b0, 6'd32});
  apb_write(track_addr(g, R_RESYNC_PATTERN), resync_word(g));
  apb_write(track_addr(g, R_RESYNC_CFG), resync_cfg_word(g));
  apb_write(track_addr(g, R_SECTOR_CFG), {4'h0, 12'(train_len[g]), 4'h0, 12'(codewords[g])});
  apb_write(track_addr(g, R_SECTOR_CFG2), loss_count[g]);
  // The payload has no run-length limit, so a run of equal bits at a low
  // ratio is a long quiet stretch. The dropout needs 255 weak samples here
  // unless a test asks for fewer.
  apb_write(track_addr(g, R_FE_DROPOUT), {12'h0, 4'h4, 8'(dropout_count[g]), 8'h08});
  if (!euclid[g]) load_euclidean_store(g);
  ctrl = 0;
  ctrl[F_CTRL_EUCLID] = euclid[g];
  ctrl[F_CTRL_DC_LOOP_EN] = dc_loop[g];
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  configure_loops(g);
endtask

// Parameter store with Euclidean-equivalent contexts: no predictor, no
// bias, ADD zero and the Euclidean weight, with T_b from the target
task automatic load_euclidean_store(int g);
  apb_write(track_addr(g, R_DET_STAGE_P1), 32'h0);
  apb_write(track_addr(g, R_DET_STAGE_P2), 32'h0);
  apb_write(track_addr(g, R_DET_STAGE_ADD), 32'h0);
  apb_write(track_addr(g, R_DET_STAGE_WEIGHT), 32'h58);
  for (int c = 0; c < NUM_CTX; c++) begin
    int branch_t[2];
    for (int d = 0; d < 2; d++) begin
      int b = 2 * c + d;
      branch_t[d] = (b[4] ? target[g][0] : -target[g][0]) + (b[3] ? target[g][1] : -target[g][1])
          + (b[2] ? target[g][2] : -target[g][2]);
    end
    apb_write(track_addr(g, R_DET_STAGE_TB0), branch_t[0] & 32'h3FF);
    apb_write(track_addr(g, R_DET_STAGE_TB1), branch_t[1] & 32'h3FF);
    apb_write(track_addr(g, R_DET_COMMIT), c);
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c) + 12'hC), 32'h58);
    apb_read_check(track_addr(g, R_DET_TB_BASE + 12'(8 * c)), branch_t[0] & 32'h3FF);
    apb_read_check(track_addr(g, R_DET_TB_BASE + 12'(8 * c + 4)), branch_t[1] & 32'h3FF);
  end
endtask

task automatic configure_noise(int g);
  logic [31:0] ctrl = 0;
  chan[g].noise = 12.0;
  chan[g].amp   = 0.0;
  apb_write(track_addr(g, R_SYNC_PATTERN), SyncPattern);
  apb_write(track_addr(g, R_SYNC_CFG), {12'h0, 4'h0, 2'b0, 6'd2, 2'b0, 6'd32});
  apb_write(track_addr(g, R_SECTOR_CFG), 32'd4);
  ctrl[F_CTRL_EUCLID] = 1'b1;
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  configure_loops(g);
endtask

task automatic enable_track(int g);
  logic [31:0] ctrl = 0;
  ctrl[F_CTRL_ENABLE] = 1'b1;
  ctrl[F_CTRL_EUCLID] = euclid[g] || role[g] == RoleNoise;
  ctrl[F_CTRL_DC_LOOP_EN] = dc_loop[g];
  run_watch[g] = 1'b0;
  run_seen[g] = 1'b0;
  enabled_now[g] = 1'b1;
  chan[g].quiet();
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  find_run_start(g, enable_effect_cycle(g));
  run_watch[g] = 1'b1;
endtask

// The front end's delay from the ADC port to its stage 1, which the frame
// marker sets so that the marked sample lands in slot 0. The slot counter
// restarts at zero in the first cycle out of every reset.
function automatic int front_end_delay(longint at_cycle);
  int shift = (at_cycle >= shift_from) ? shift_cycles : 0;
  int delay = int'((3 - shift + reset_release) % FRAME_LEN);
  return (delay < 0) ? delay + FRAME_LEN : delay;
endfunction

// Sample 0 of a track's run is the first sample of its slot that reaches
// stage 1 of the front end in or after the cycle in which ENABLE takes
// effect. A sample at the port in cycle p is in stage 1 in cycle p + 1 + d
// and leaves the front end in cycle p + 5 + d.
function automatic void find_run_start(int g, longint effect);
  int delay = front_end_delay(effect);
  for (longint port = effect - 1 - delay; port < effect + 3 - delay; port++) begin
    if (position_of(stream_cycle(port)) == g % TRACKS_PER_LANE) begin
      run_frame[g] = frame_of(stream_cycle(port));
      run_fe_cycle[g] = port + 5 + delay;
    end
  end
endfunction

// cycle in which the word of a track's next frame from a cycle on is at the
// timing recovery input, which takes a command pulse of that cycle or earlier
function automatic longint itr_input_cycle(int g, longint from_cycle);
  int delay = front_end_delay(from_cycle);
  longint result = from_cycle;
  for (longint port = from_cycle - 6 - delay; port < from_cycle - 2 - delay; port++) begin
    if (position_of(stream_cycle(port)) == g % TRACKS_PER_LANE) result = port + 6 + delay;
  end
  return result;
endfunction

// Places a sector on the track's bit grid. Strobe k of the run falls at
// sample 1 + START + k * T of the run, and the cell it samples starts phase
// bits earlier.
task automatic place_sector(int g, int grid_cell);
  rft_tb_rng       payload = new(64'(seed) * 31 + 64'(g) * 1009 + 64'(sectors_done[g]));
  real             strobe0 = real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0;
  longint unsigned media_seed = 64'(seed) * 7 + 64'(g) * 104729 + 64'(sectors_done[g]);
  first_cell[g] = grid_cell;
  sector[g] = new();
  sector[g].codewords = codewords[g];
  sector[g].train_len = train_len[g];
  sector[g].resync_every = resync_every[g];
  sector[g].resync_pattern = resync_word(g);
  sector[g].resync_len = resync_len[g];
  sector[g].odd_parity_row = odd_parity_row[g];
  sector[g].resync_flips = resync_flips[g];
  sector[g].preamble_len = preamble_length(g);
  sector[g].build(payload);
  if (corrupt_sync[g])
    for (int i = 0; i < 8; i++)
      sector[g].bits[sector[g].sync_start+4*i] = !sector[g].bits[sector[g].sync_start+4*i];
  // a given number of wrong mark bits, every fourth from the first
  for (int i = 0; i < sync_errors[g]; i++)
    sector[g].bits[sector[g].sync_start+4*i] = !sector[g].bits[sector[g].sync_start+4*i];
  chan[g].start_grid(run_frame[g], strobe0 + (real'(grid_cell) - phase[g] + placement_offset(g
                     )) * chan[g].bit_period, media_seed);
  foreach (sector[g].bits[i]) chan[g].push_bit(sector[g].bits[i]);
  sb.expect_sector(g, sector[g].words);
  write_written(g, sectors_done[g], sector[g]);
  write_truth(g);
  sectors_done[g]++;
endtask

// sample time of a bit of the sector, of a codeword bit, and the cycle by
// which the track has written its decision
function automatic real cell_time(int g, int sector_bit);
  return real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0
      + real'(first_cell[g] + sector_bit) * chan[g].bit_period;
endfunction

function automatic real bit_time(int g, int row, int position);
  return cell_time(g, sector[g].position(row, position));
endfunction

function automatic longint cycle_at_frame(real frame);
  return longint'(frame * FRAME_LEN);
endfunction

function automatic longint decision_cycle(int g, int grid_cell);
  real strobe = real'(run_frame[g]) + 1.0 + real'(grid_cell + det_delay[g] + ReleaseSteps + 16)
      * chan[g].bit_period;
  return longint'(strobe * FRAME_LEN);
endfunction

// the codeword bit that the detector decides from the sample at a frame
function automatic void bit_at_frame(int g, int frame, output int row, output int position);
  real offset = (real'(frame) - real'(run_frame[g]) - 1.0 - real'(start_reg[g]) / 65536.0)
      / chan[g].bit_period + phase[g];
  int grid_cell = int'($floor(offset)) - first_cell[g];
  row = -1;
  position = 0;
  for (int r = 0; r < sector[g].codewords; r++) begin
    if (grid_cell >= sector[g].word_start[r] && grid_cell < sector[g].word_start[r] + 64) begin
      row = r;
      position = grid_cell - sector[g].word_start[r];
    end
  end
endfunction

function automatic int frame_at_bit(int g, int row, int position);
  return int'($floor(bit_time(g, row, position) - phase[g] * chan[g].bit_period +
                     0.5 * chan[g].bit_period));
endfunction

// configure, enable and start every planned track
task automatic start_phase();
  longint limit;
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (enabled_now[g]) apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    enabled_now[g] = 1'b0;
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleData) configure_track(g);
    else if (role[g] == RoleNoise) configure_noise(g);
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleOff) continue;
    enable_track(g);
    if (role[g] == RoleNoise) chan[g].start_grid(run_frame[g], 0.0, 64'(seed) + 64'(g));
    if (role[g] == RoleData) place_sector(g, FirstCell + skew_bits[g]);
  end

  cover_phase();
  limit = cycle + 400;
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleOff) continue;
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

task automatic finish_phase();
  while (!sb.complete() && cycle < deadline) @(posedge clk);
  check(sb.complete(), $sformatf("output incomplete at cycle %0d", cycle));
  idle(600);
  sb.finish_phase();
endtask

// tests
task automatic test_traffic(real bit_rate, int max_skew);
  rft_tb_rng pick = new(64'(seed) + 99);
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = bit_rate;
    start_reg[g] = int'(pick.below(65536));
    skew_bits[g] = int'(pick.below(max_skew + 1));
    dc_loop[g] = (g % 3 == 1);
    euclid[g] = (g % 4 != 3);
  end
  start_phase();
  finish_phase();
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
endtask

// every track at 20, 50 and 80 Mb/s in turn, the fourth of each lane with
// the parameter store in place of the Euclidean metric
task automatic test_basic();
  real rates[3] = '{20.0, 50.0, 80.0};
  foreach (rates[i]) begin
    clear_plan();
    for (int g = 0; g < NT; g++) begin
      role[g] = RoleData;
      rate[g] = rates[i];
      start_reg[g] = (g * 12345 + i * 777) % 65536;
      euclid[g] = (g % 4 != 3);
    end
    start_phase();

    // register reads in mid-traffic return what was written
    idle(1000);
    for (int g = 0; g < NT; g++) begin
      apb_read_check(track_addr(g, R_TRK_BIT_PERIOD), period_reg[g]);
      apb_read_check(track_addr(g, R_DET_TARGET), {
                     8'h0, 8'(target[g][2]), 8'(target[g][1]), 8'(target[g][0])});
      apb_read_check(track_addr(g, R_TRK_STATUS), 32'h1, 32'h1);
    end
    finish_phase();
    for (int g = 0; g < NT; g++) begin
      apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), i + 1);
      apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_PARITY_FAIL)), 32'h0);
    end
  end
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
endtask

task automatic test_skew();
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 20.0;
    skew_bits[g] = (NT > 1) ? (60 * g) / (NT - 1) : 0;
    start_reg[g] = (g * 40503) % 65536;
  end
  start_phase();
  finish_phase();
  check(sb.erased_groups == 0, $sformatf("%0d erased groups with 60 bits of skew", sb.erased_groups
        ));
endtask

// one saturated sample in row 1 of track 0, at ratio 0.24 and at 0.96
task automatic test_clip();
  real rates[2] = '{20.0, 80.0};
  foreach (rates[i]) begin
    int g = 0;
    int frame;
    int row, position;
    clear_plan();
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = rates[i];
      start_reg[t] = (t * 9001) % 65536;
    end
    start_phase();
    frame = frame_at_bit(g, 1, 24);
    chan[g].add_clip(frame, 127);
    // the flag rides with the main tap, FIR_TAPS / 2 words behind the newest
    bit_at_frame(g, frame, row, position);
    position += FIR_TAPS / 2 - det_delay[g];
    check(row == 1, $sformatf("clip of track %0d lands in row %0d", g, row));
    sb.expect_erasure(g, row, position, 3);
    finish_phase();
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SAT)), i + 1);
  end
  check(sb.bit_errors == 0, $sformatf("%0d bit errors outside erased groups", sb.bit_errors));
endtask
// thermal asperity in row 2 of track 1, with the DC loop running
task automatic test_asperity();
  int g = 1;
  int frame;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 6;
    dc_loop[t] = 1'b1;
  end
  start_phase();
  frame = frame_at_bit(g, 2, 20);
  chan[g].add_asperity(real'(frame), 70.0, 120.0);
  sb.allow_errors(g, 2, 3);
  sb.expect_erasure(g, 2, 42, 22);
  finish_phase();
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_TA)), 32'h1);
  apb_read_check(track_addr(g, R_TRK_STATUS), 32'h0, 32'h20);
endtask

// track 2 disabled in row 1 while its lane-mates run on
task automatic test_dead_track();
  int g = 2;
  longint when;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 5;
    start_reg[t] = (t * 7777) % 65536;
  end
  start_phase();
  when = decision_cycle(g, first_cell[g] + sector[g].position(1, 32));
  sb.allow_cut(g, 0, 3);
  while (cycle < when) @(posedge clk);
  apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
  idle(16);
  apb_read_check(track_addr(g, R_TRK_STATUS), 32'h0, 32'h1F);
  finish_phase();
  check(sb.seen.exists(rft_tb_scoreboard::key(g, 0)), "row 0 of the dead track lost");
endtask

// track 1 misses its sync mark and rejoins at the resync mark before row 2,
// in a sector with a training burst
task automatic test_sync_miss();
  int g = 1;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 6;
    train_len[t] = 48;
    resync_every[t] = 2;
    window_auto[t] = 1'b1;
  end
  corrupt_sync[g] = 1'b1;
  start_phase();
  sb.expect_unsync(g, 0, 1);
  sb.expect_resync(g, 2);
  finish_phase();
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), 32'h1);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), 32'h0);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_RESYNC_FOUND)), 32'h2);
  for (int t = 0; t < NT; t++)
    if (t != g) apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), 32'h1);
endtask

// Frame n of a track's run has a strobe of its own when one of the strobe
// times 1 + START + k * T of the run lies in its current interval, samples
// n - 2 to n - 1. Phase steps of whole bit periods keep this set of frames.
function automatic bit frame_has_strobe(int g, int n);
  real period = real'(period_reg[g]) / 2097152.0;
  real first = 1.0 + real'(start_reg[g]) / 65536.0;
  int  k = int'($ceil((real'(n - 2) - first) / period));
  if (k < 0) k = 0;
  return first + real'(k) * period < real'(n - 1);
endfunction

// index in the track's run of the word at the timing recovery input in a cycle
function automatic int run_index(int g, longint itr_cycle);
  longint port = itr_cycle - 6 - front_end_delay(itr_cycle);
  return frame_of(stream_cycle(port)) - run_frame[g];
endfunction

task automatic wait_until(longint until_cycle);
  while (cycle < until_cycle) @(posedge clk);
endtask

// Two steps of minus one bit period in consecutive frames of a track. The
// first one takes a frame with a strobe of its own, so it leaves a stuff in
// the backlog, and the late strobe of the second one finds the backlog full
// and is dropped, which is a slip. The period is a multiple of 128, so a step
// is exactly one bit.
task automatic force_slip(int g);
  int     step = -(period_reg[g] / 128);
  longint first;
  // a transfer started now has its setup phase in the next cycle
  while (!frame_has_strobe(g, run_index(g, itr_input_cycle(g, cycle + 3)))) @(posedge clk);
  first = itr_input_cycle(g, cycle + 3);
  apb_write(track_addr(g, R_TRK_PHASE_STEP), step & 32'hFFFF);
  check(itr_input_cycle(g, write_effect_cycle()) == first, $sformatf(
        "phase step of track %0d not taken in the planned frame", g));
  apb_write(track_addr(g, R_TRK_PHASE_STEP), step & 32'hFFFF);
  check(itr_input_cycle(g, write_effect_cycle()) == first + FRAME_LEN, $sformatf(
        "phase steps of track %0d not in consecutive frames", g));
endtask

// one slip in row 1 of track 0 at a ratio near 1
task automatic test_slip();
  int g = 0;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 78.0;
    codewords[t] = 6;
    resync_every[t] = 2;
  end
  start_phase();
  sb.expect_unsync(g, 1, 1);
  sb.expect_resync(g, 2);
  wait_until(cycle_at_frame(bit_time(g, 1, 20)));
  force_slip(g);
  finish_phase();
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SLIP)), 32'h1);
endtask

// A slip 20 bits after the resync mark in front of row 2, while the mark's
// decisions are still in the detector, and a slip in the middle of the mark
// in front of row 6. Neither mark may realign the track, so rows 2, 3, 6 and
// 7 are unsynchronized, and the marks in front of rows 4 and 8 realign it.
task automatic test_slip_old_resync();
  int g = 0;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 78.0;
    codewords[t] = 10;
    resync_every[t] = 2;
  end
  start_phase();
  sb.expect_unsync(g, 2, 3);
  sb.expect_resync(g, 4);
  sb.expect_unsync(g, 6, 7);
  sb.expect_resync(g, 8);
  wait_until(cycle_at_frame(bit_time(g, 2, 20)));
  force_slip(g);
  wait_until(cycle_at_frame(cell_time(g, sector[g].resync_start[2] + ResyncLen / 2)));
  force_slip(g);
  finish_phase();
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SLIP)), 32'h2);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_RESYNC_FOUND)), 32'h3);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_RESYNC_MISS)), 32'h1);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_PARITY_FAIL)), 32'h0);
endtask

// Track 1's sync window closes 96 bits before its mark, so it flywheels 96
// bits ahead of its lane-mates, more than the skew limit. A flywheeled track
// never leads, so no segment of the other tracks may time out.
task automatic test_flywheel_leader();
  int g = 1;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 5;
    train_len[t] = 48;
    window_auto[t] = 1'b1;
    start_reg[t] = (t * 5555) % 65536;
  end
  window_early[g] = 96;
  start_phase();
  sb.expect_unsync(g, 0, codewords[g] - 1);

  // in row 1 the track flywheels and its lane-mates have found positions
  wait_until(decision_cycle(g, first_cell[g] + sector[g].position(1, 32)));
  for (int t = 0; t < NT; t++)
    apb_read_check(track_addr(t, R_TRK_STATUS), (t == g) ? 32'h15 : 32'h13, 32'h1F);
  finish_phase();
  check(sb.timeouts == 0, $sformatf("%0d segments timed out", sb.timeouts));
  for (int t = 0; t < NT; t++) begin
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), (t == g) ? 0 : 1);
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), (t == g) ? 1 : 0);
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_LATE_DROP)), 32'h0);
  end
endtask

// The AFE's sample stream slips by one cycle in row 2, so from then on the
// frame marker arrives one slot late. The lane takes the new position, flags
// one word of every track, counts one frame error on every enabled track,
// and each track keeps its own stream. Track 3 is disabled.
task automatic test_frame_marker();
  int shift_frame;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = (t % TRACKS_PER_LANE == 3) ? RoleOff : RoleData;
    rate[t] = 50.0;
    codewords[t] = 5;
    start_reg[t] = (t * 3333) % 65536;
  end
  start_phase();
  wait_until(cycle_at_frame(bit_time(0, 2, 32)));
  shift_from   = cycle + 10;
  shift_cycles = 1;
  shift_frame  = frame_of(stream_cycle(shift_from));
  for (int t = 0; t < NT; t++) begin
    int row, position;
    if (role[t] != RoleData) continue;
    bit_at_frame(t, shift_frame, row, position);
    position += FIR_TAPS / 2 - det_delay[t];
    check(row >= 0, $sformatf("frame marker slip outside the codewords of track %0d", t));
    sb.expect_erasure(t, row, position, 4);
  end
  finish_phase();
  for (int t = 0; t < NT; t++) begin
    bit enabled = role[t] == RoleData;
    apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * EVT_FRAME_ERR)), enabled ? 1 : 0);
    apb_read_check(track_addr(t, R_TRK_IRQ_STATUS), enabled ? (1 << EVT_FRAME_ERR) : 0,
                   1 << EVT_FRAME_ERR);
  end
endtask

// An amplitude dip of 220 samples from row 2 of track 1 with DO_COUNT at 64.
// The bits of the dropout are erased, one DROPOUT is counted, the weak bits
// before the flag may be wrong, and rows 5 and 6 are clean again.
task automatic test_dropout();
  int g = 1;
  int dip;
  int first_row, last_row, row, position;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 7;
    start_reg[t] = (t * 2345) % 65536;
  end
  dropout_count[g] = 64;
  start_phase();
  dip = frame_at_bit(g, 2, 8);
  chan[g].add_dropout(real'(dip), 220.0, 0.97);
  bit_at_frame(g, dip, first_row, position);
  bit_at_frame(g, dip + 280, last_row, position);
  sb.allow_errors(g, first_row, last_row);
  bit_at_frame(g, dip + 160, row, position);
  sb.expect_erasure(g, row, position + FIR_TAPS / 2 - det_delay[g], 8);
  check(first_row == 2 && last_row < codewords[g] - 2, $sformatf(
        "dropout of track %0d covers rows %0d to %0d", g, first_row, last_row));

  wait_until(cycle_at_frame(real'(dip + 160)));
  apb_read_check(track_addr(g, R_TRK_STATUS), 32'h40, 32'h40);
  finish_phase();
  apb_read_check(track_addr(g, R_TRK_STATUS), 32'h0, 32'h40);
  apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_DROPOUT)), 32'h1);
  apb_read_check(track_addr(g, R_TRK_IRQ_STATUS), 1 << EVT_DROPOUT, 1 << EVT_DROPOUT);
endtask

// Events on every track with all interrupt enables low: status bits and
// counters show exactly the events, and irq stays low. Track 0 has a row of
// odd parity, track 1 a clipped preamble sample, track 2 a corrupted sync
// mark and track 3 a sync window that closes 40 bits early, with loss of
// sync after one missed resync mark. Then interrupt enables, W1C and counter
// clears, one step at a time.
task automatic test_irq();
  int expected[NT][EVT_W];
  int resync_mark = 2;
  int parity_track = 0;
  int clip_track = 1;
  int miss_track = 2;
  int early_track = 3;
  check(NT >= 4, "the interrupt test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 4;
    resync_every[t] = resync_mark;
    window_auto[t] = 1'b1;
    start_reg[t] = (t * 4444) % 65536;
    for (int e = 0; e < EVT_W; e++) expected[t][e] = 0;
  end
  odd_parity_row[parity_track] = 1;
  corrupt_sync[miss_track] = 1'b1;
  window_early[early_track] = 40;
  loss_count[early_track] = 1;
  start_phase();
  chan[clip_track].add_clip(int'(cell_time(clip_track, sector[clip_track].sync_start / 2)), 127);

  expected[parity_track][EVT_SYNC_FOUND] = 1;
  expected[parity_track][EVT_RESYNC_FOUND] = 1;
  expected[parity_track][EVT_PARITY_FAIL] = 1;
  expected[clip_track][EVT_SAT] = 1;
  expected[clip_track][EVT_SYNC_FOUND] = 1;
  expected[clip_track][EVT_RESYNC_FOUND] = 1;
  expected[miss_track][EVT_SYNC_MISS] = 1;
  expected[miss_track][EVT_RESYNC_FOUND] = 1;
  expected[early_track][EVT_SYNC_MISS] = 1;
  expected[early_track][EVT_RESYNC_MISS] = 1;
  expected[early_track][EVT_LOSS_OF_SYNC] = 1;
  sb.expect_unsync(miss_track, 0, resync_mark - 1);
  sb.expect_resync(miss_track, resync_mark);
  sb.expect_unsync(early_track, 0, codewords[early_track] - 1);
  finish_phase();

  // status and counters, every enable low
  for (int t = 0; t < NT; t++) begin
    logic [31:0] status = 0;
    for (int e = 0; e < EVT_W; e++) begin
      apb_read_check(track_addr(t, R_COUNT_BASE + 12'(4 * e)), expected[t][e]);
      status[e] = expected[t][e] > 0;
    end
    apb_read_check(track_addr(t, R_TRK_IRQ_STATUS), status);
    apb_read_check(track_addr(t, R_TRK_IRQ_STATUS), status);
  end
  check(!irq, "irq high with every interrupt enable low");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);

  // an enable of a bit that is not set
  apb_write(track_addr(miss_track, R_TRK_IRQ_ENABLE), 1 << EVT_SAT);
  idle(4);
  check(!irq, "irq high for an enabled status bit that is clear");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);

  // irq follows the enable of a set bit
  apb_write(track_addr(miss_track, R_TRK_IRQ_ENABLE), (1 << EVT_SAT) | (1 << EVT_SYNC_MISS));
  idle(4);
  check(irq, "irq low with an enabled status bit set");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h1);
  apb_write(track_addr(miss_track, R_TRK_IRQ_ENABLE), 32'h0);
  idle(4);
  check(!irq, "irq high after the enable was cleared");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);
  apb_write(track_addr(miss_track, R_TRK_IRQ_ENABLE), 1 << EVT_SYNC_MISS);
  idle(4);
  check(irq, "irq low after the enable was set again");

  // W1C clears only the bits written with 1
  apb_write(track_addr(miss_track, R_TRK_IRQ_STATUS), 1 << EVT_RESYNC_FOUND);
  apb_read_check(track_addr(miss_track, R_TRK_IRQ_STATUS), 1 << EVT_SYNC_MISS);
  idle(4);
  check(irq, "irq low although the enabled status bit was not cleared");
  apb_write(track_addr(miss_track, R_TRK_IRQ_STATUS), 1 << EVT_SYNC_MISS);
  apb_read_check(track_addr(miss_track, R_TRK_IRQ_STATUS), 32'h0);
  idle(4);
  check(!irq, "irq high after the status bit was cleared");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);

  // two tracks request, and irq drops when the last one is cleared
  apb_write(track_addr(parity_track, R_TRK_IRQ_ENABLE), 1 << EVT_PARITY_FAIL);
  apb_write(track_addr(clip_track, R_TRK_IRQ_ENABLE), 1 << EVT_SAT);
  idle(4);
  check(irq, "irq low with two tracks requesting");
  apb_write(track_addr(parity_track, R_TRK_IRQ_STATUS), 32'hFFFF);
  idle(4);
  check(irq, "irq low while track 1 still requests");
  apb_read_check(track_addr(parity_track, R_TRK_IRQ_STATUS), 32'h0);
  apb_write(track_addr(clip_track, R_TRK_IRQ_STATUS), 1 << EVT_SAT);
  idle(4);
  check(!irq, "irq high after both tracks were cleared");
  apb_read_check(track_addr(clip_track, R_TRK_IRQ_STATUS),
                 (1 << EVT_SYNC_FOUND) | (1 << EVT_RESYNC_FOUND));

  // a global enable without a global status bit
  apb_write(global_addr(R_GLB_IRQ_ENABLE), 32'h1);
  idle(4);
  check(!irq, "irq high for a global enable without a status bit");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);

  // a write clears a counter, whatever the data, and no other counter
  apb_write(track_addr(miss_track, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), 32'h1234);
  apb_read_check(track_addr(miss_track, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), 32'h0);
  apb_read_check(track_addr(miss_track, R_COUNT_BASE + 12'(4 * EVT_RESYNC_FOUND)), 32'h1);
  apb_read_check(track_addr(early_track, R_COUNT_BASE + 12'(4 * EVT_SYNC_MISS)), 32'h1);
  apb_read_check(track_addr(parity_track, R_COUNT_BASE + 12'(4 * EVT_PARITY_FAIL)), 32'h1);
endtask

function automatic int first_difference(int unsigned a[$], int unsigned b[$]);
  for (int i = 0; i < a.size() && i < b.size(); i++) if (a[i] != b[i]) return i;
  return (a.size() == b.size()) ? -1 : ((a.size() < b.size()) ? a.size() : b.size());
endfunction

// The same track three times, with lane-mates carrying data, noise and
// nothing, and a reset between the runs. Its decisions and its segments must
// match exactly.
task automatic test_isolation();
  int                 g = 1;
  int unsigned        reference_decisions[$];
  bit          [63:0] reference_data     [$];
  bit          [31:0] reference_user     [$];
  string              names              [3] = '{"data", "noise", "nothing"};
  for (int run = 0; run < 3; run++) begin
    bit [63:0] data[$];
    bit [31:0] user[$];
    int keep;
    if (run > 0) begin
      apply_reset(6);
      sb.restart_stream();
    end
    clear_plan();
    // the same sector, payload and noise in every run
    for (int t = 0; t < NT; t++) sectors_done[t] = 0;
    for (int t = 0; t < NT; t++) begin
      if (t / TRACKS_PER_LANE != g / TRACKS_PER_LANE) continue;
      role[t] = (t == g) ? RoleData : (run == 0) ? RoleData : (run == 1) ? RoleNoise : RoleOff;
      rate[t] = 50.0;
      start_reg[t] = (t * 4321) % 65536;
    end
    start_phase();
    finish_phase();
    sb.track_segments(g, data, user);
    check(data.size() == 5 * codewords[g], $sformatf(
          "run with %s: %0d beats of track %0d", names[run], data.size(), g));
    // the decisions up to the end of the last codeword, which do not depend
    // on how long the run went on
    keep = first_cell[g] + sector[g].position(codewords[g] - 1, 64) + det_delay[g];
    while (decision_log[g].size() > keep) void'(decision_log[g].pop_back());
    if (run == 0) begin
      reference_decisions = decision_log[g];
      reference_data = data;
      reference_user = user;
      check(reference_decisions.size() > 0, "no decisions of the isolated track");
    end else begin
      int first = first_difference(decision_log[g], reference_decisions);
      check(first < 0, $sformatf(
            "decisions of track %0d differ from decision %0d on (of %0d and %0d) with lane-mates carrying %s",
            g,
            first,
            decision_log[g].size(),
            reference_decisions.size(),
            names[run]
            ));
      check(data == reference_data && user == reference_user, $sformatf(
            "segments of track %0d differ with lane-mates carrying %s", g, names[run]));
    end
  end
endtask

// Reset in mid-traffic while an APB read waits and a segment is on the
// stream, then an APB transfer and a ready stream in the first cycle after
// reset, and a clean run afterwards
task automatic test_reset();
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 65.0;
  end
  start_phase();
  while (!(m_axis_tvalid && cycle > 0) && cycle < deadline) @(posedge clk);
  check(m_axis_tvalid, "no output before the mid-traffic reset");
  idle(2);

  // an access in flight when reset hits
  #(DriveDelay);
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = 1'b0;
  apb_bus.paddr = global_addr(R_GLB_ID);
  @(posedge clk);
  #(DriveDelay);
  apb_bus.penable = 1'b1;
  wr_tvalid = '1;
  #(ClockPeriod * 0.2);
  assert_reset();
  sb.new_phase();
  sb.restart_stream();
  repeat (5) @(posedge clk);
  #(DriveDelay);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  #(ClockPeriod * 0.1);
  release_reset();

  // first cycle out of reset: APB setup phase, stream ready, write data offered
  apb_read_check(global_addr(R_GLB_ID), RDC_ID_VALUE);
  wr_tvalid = '0;
  for (int g = 0; g < NT; g++) begin
    apb_read_check(track_addr(g, R_TRK_CTRL), 32'h0);
    apb_read_check(track_addr(g, R_TRK_STATUS), 32'h0);
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), 32'h0);
  end
  for (int g = 0; g < NT; g++) begin
    chan[g] = new(g, 64'(seed) * 17 + 64'(g));
    enabled_now[g] = 1'b0;
  end
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 35.0;
  end
  start_phase();
  finish_phase();
endtask

// All tracks at 80 Mb/s with TREADY low 20% of the time. The test is about
// loss, so bit errors are counted and reported, not failed.
task automatic test_throughput();
  longint first_cycle;
  clear_plan();
  sb.count_bit_errors = 1'b1;
  ready_mode = ReadyRandom;
  ready_low_permille = 200;
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 80.0;
    codewords[g] = 24;
    start_reg[g] = (g * 2999) % 65536;
    skew_bits[g] = g % 8;
  end
  start_phase();
  first_cycle = cycle;
  finish_phase();
  check(sb.overflow_rows == 0, $sformatf("%0d rows flagged OVERFLOW", sb.overflow_rows));
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  $display("throughput: %0d beats in %0d cycles, %0d bit errors", out_beats, cycle - first_cycle,
           sb.bit_errors);
endtask

// The stream stalls on the first beat until every ring holds six segments,
// and is released half a codeword before a seventh arrives. Rows are then
// discarded or cut, and the next row sent after each must carry OVERFLOW.
task automatic test_overflow();
  int     discarded = 0;
  int     cut = 0;
  int     events = 0;
  int     row_zero = 0;
  bit     flag_due = 1'b0;
  longint stall;
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 80.0;
    codewords[g] = 16;
  end
  ready_mode = ReadyPeriodic;
  ready_period = 1 << 30;
  ready_low_cycles = 1 << 30;
  start_phase();
  sb.overflow_ok = 1'b1;
  sb.missing_ok = 1'b1;
  stall = deadline;
  for (int g = 0; g < NT; g++) begin
    longint sixth = decision_cycle(g, first_cell[g] + sector[g].position(5, 63));
    longint seventh = decision_cycle(g, first_cell[g] + sector[g].position(6, 63));
    if ((sixth + seventh) / 2 < stall) stall = (sixth + seventh) / 2;
  end
  wait_until(stall);
  check(m_axis_tvalid, "no row waits on the stalled stream");
  ready_mode = ReadyAlways;

  // a discarded or cut row never completes, so wait for the last rows
  while (!last_rows_sent() && cycle < deadline) @(posedge clk);
  check(last_rows_sent(), $sformatf("last rows not sent by cycle %0d", cycle));
  idle(600);
  sb.finish_phase();

  // A row is sent whole, cut after a prefix of its tracks, or not at all, and
  // the next row sent after a cut or discard carries OVERFLOW
  for (int r = 0; r < codewords[0]; r++) begin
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
    if (r == 0) row_zero = present;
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
  check(discarded + cut > 0, "the stalled stream discarded or cut no row");

  // At equal positions the stall holds row 0 with the segments of tracks 0
  // and 1 read into the FIFO, so the later tracks' rings fill first and row 0
  // is cut after tracks 0 and 1
  if (NT > 2)
    check(row_zero == 2, $sformatf("row 0 sent with %0d tracks, not cut after 2", row_zero));

  // counters, status and the global interrupt
  for (int g = 0; g < NT; g++) begin
    logic [31:0] count;
    apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_LATE_DROP)), 32'h0);
    apb_read(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_OVERFLOW)), count);
    events += int'(count);
  end
  // every lane with a full ring raises one event per discard or cut
  check(NUM_LANES == 1 ? events == discarded + cut : events >= discarded + cut, $sformatf(
        "%0d OVERFLOW events for %0d discarded and %0d cut rows", events, discarded, cut));
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), discarded + cut);
  apb_read_check(global_addr(R_GLB_IRQ_STATUS), 32'h1);
  check(!irq, "irq high with every interrupt enable low");
  apb_write(global_addr(R_GLB_IRQ_ENABLE), 32'h1);
  idle(4);
  check(irq, "irq low with the global overflow status enabled");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h100);
  apb_write(global_addr(R_GLB_IRQ_STATUS), 32'h1);
  apb_read_check(global_addr(R_GLB_IRQ_STATUS), 32'h0);
  idle(4);
  check(!irq, "irq high after the global status was cleared");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);
  apb_write(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
endtask

function automatic bit last_rows_sent();
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleData && !sb.seen.exists(rft_tb_scoreboard::key(g, codewords[g] - 1)))
      return 1'b0;
  end
  return 1'b1;
endfunction

task automatic run_test();
  real plus_rate;
  if (!$value$plusargs("rate=%f", plus_rate)) plus_rate = 50.0;
  init_test();
  open_dumps();
  open_loop_checks();
  apply_reset(8);
  case (test_name)
    "regs": test_regs();
    "basic": test_basic();
    "traffic": test_traffic(plus_rate, 20);
    "skew": test_skew();
    "clip": test_clip();
    "asperity": test_asperity();
    "dead_track": test_dead_track();
    "sync_miss": test_sync_miss();
    "slip": test_slip();
    "slip_old_resync": test_slip_old_resync();
    "flywheel_leader": test_flywheel_leader();
    "frame_marker": test_frame_marker();
    "dropout": test_dropout();
    "irq": test_irq();
    "isolation": test_isolation();
    "reset": test_reset();
    "throughput": test_throughput();
    "overflow": test_overflow();
    "random": test_random();
    default: begin
      bit found;
      run_servo_test(found);
      if (!found) run_loop_test(test_name, plus_rate, found);
      if (!found) run_acq_test(found);
      if (!found) run_data_test(found);
      if (!found) run_saturate_test(found);
      if (!found) run_stat_test(test_name, found);
      if (!found) run_review_test(found);
      if (!found) run_corner_test(found);
      if (!found) fail($sformatf("unknown test %s", test_name));
    end
  endcase
  finish_test();
endtask

// Register map: reset values, field widths, refusals, commands, events,
// interrupt and counters
task automatic test_regs();
  logic [31:0] value;
  int last = NT - 1;
  logic [11:0] loop_state[2] = '{R_TRK_LOOP_FREQ, R_TRK_LOOP_GAIN};
  register_row_t trk[26] = '{
      '{R_TRK_CTRL, 32'h0, 32'h0000_001F},
      '{R_TRK_BIT_PERIOD, 32'h0040_0000, 32'h00FF_FFFF},
      '{R_TRK_START_PHASE, 32'h0, 32'h0000_FFFF},
      '{R_TRK_IRQ_ENABLE, 32'h0, 32'h0000_FFFF},
      '{R_FE_DC, 32'h0000_6A00, 32'h0000_FFFF},
      '{R_FE_ASYM, 32'h0, 32'h0000_03FF},
      '{R_FE_TA, 32'h0004_2030, 32'h000F_FFFF},
      '{R_FE_DROPOUT, 32'h0004_2008, 32'h000F_FFFF},
      '{R_AGC_CFG, 32'h0080_0100, 32'h00FF_03FF},
      '{R_AGC_LOOP, RESET_AGC_LOOP, MASK_AGC_LOOP},
      '{R_ITR_LOOP, RESET_ITR_LOOP, MASK_ITR_LOOP},
      '{R_ITR_SLIP, RESET_ITR_SLIP, MASK_ITR_SLIP},
      '{R_EQ_CFG, RESET_EQ_CFG, MASK_EQ_CFG},
      '{R_DET_CFG, 32'h0000_0580, 32'h0000_0FFF},
      '{R_DET_TARGET, 32'h0000_0020, 32'h00FF_FFFF},
      '{R_STAT_CFG, RESET_STAT_CFG, MASK_STAT_CFG},
      '{R_SYNC_PATTERN, 32'h0, 32'hFFFF_FFFF},
      '{R_SYNC_CFG, 32'h0000_0020, 32'hFFF0_3F3F},
      '{R_RESYNC_PATTERN, 32'h0, 32'hFFFF_FFFF},
      '{R_RESYNC_CFG, 32'h0000_0020, 32'hFFFF_3F3F},
      '{R_SECTOR_CFG, 32'h0, 32'h0FFF_0FFF},
      '{R_SECTOR_CFG2, 32'h0000_0004, 32'h0000_000F},
      '{R_PRE_CFG, RESET_PRE_CFG, MASK_PRE_CFG},
      '{R_PRE_SEARCH, RESET_PRE_SEARCH, MASK_PRE_SEARCH},
      '{R_WR_CFG, RESET_WR_CFG, MASK_WR_CFG},
      '{R_WR_PERIOD, RESET_WR_PERIOD, MASK_WR_PERIOD}
  };

  // global block
  apb_read_check(global_addr(R_GLB_ID), RDC_ID_VALUE);
  apb_read_check(global_addr(R_GLB_CONFIG), {
                 15'h0, 1'b1, 3'h0, 5'(FIR_TAPS), 4'(TRACKS_PER_LANE), 4'(NUM_LANES)});
  apb_read_check(global_addr(R_GLB_OUT_CFG), 32'h40);
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);
  apb_read_check(global_addr(R_GLB_IRQ_STATUS), 32'h0);
  apb_read_check(global_addr(R_GLB_IRQ_ENABLE), 32'h0);
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  apb_read_check(global_addr(R_GLB_PPP_CFG), 32'h0);
  for (int i = 0; i < NUM_PPP_EVENTS; i++)
    apb_read_check(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), 32'h0);
  apb_write(global_addr(R_GLB_PPP_CFG), 32'hA5C2_5A3C);
  apb_read_check(global_addr(R_GLB_PPP_CFG), 32'hA5C2_5A3C & MASK_GLB_PPP_CFG);
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
  for (int i = 0; i < NUM_PPP_EVENTS; i++) begin
    apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), 32'h5A3C_A5C3 ^ i);
    apb_read_check(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)),
                   (32'h5A3C_A5C3 ^ i) & MASK_GLB_PPP_EVENT);
  end
  for (int i = 0; i < NUM_PPP_EVENTS; i++)
    apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), 32'h0);

  // the loops' read-only state ignores writes
  begin
    logic [31:0] held;
    foreach (loop_state[i]) begin
      apb_read(track_addr(last, loop_state[i]), held);
      apb_write(track_addr(last, loop_state[i]), ~held);
      apb_read_check(track_addr(last, loop_state[i]), held);
    end
  end
  apb_write(global_addr(R_GLB_OUT_CFG), 32'hFFFF_FF3C);
  apb_read_check(global_addr(R_GLB_OUT_CFG), 32'h3C, 32'hFF);
  apb_write(global_addr(R_GLB_ID), 32'h0);
  apb_read_check(global_addr(R_GLB_ID), RDC_ID_VALUE);

  // reset values and fields of the first and the last track
  foreach (trk[i]) begin
    apb_read_check(track_addr(0, trk[i].offset), trk[i].reset);
    apb_read_check(track_addr(last, trk[i].offset), trk[i].reset);
  end
  for (int i = 0; i < FIR_TAPS; i++)
    apb_read_check(track_addr(last, R_FIR_COEF_BASE + 12'(4 * i)),
                   (i == FIR_TAPS / 2) ? 32'h100 : 32'h0);
  for (int e = 0; e < EVT_W; e++) apb_read_check(track_addr(last, R_COUNT_BASE + 12'(4 * e)), 0);
  foreach (trk[i]) begin
    logic [31:0] pattern = 32'hA5C3_5A3C;
    if (trk[i].offset == R_TRK_CTRL || trk[i].offset == R_TRK_BIT_PERIOD) continue;
    // mark lengths stay legal
    if (trk[i].offset == R_SYNC_CFG || trk[i].offset == R_RESYNC_CFG) pattern[5:0] = 6'd24;
    apb_write(track_addr(last, trk[i].offset), pattern);
    apb_read_check(track_addr(last, trk[i].offset), pattern & trk[i].mask);
    apb_read_check(track_addr(0, trk[i].offset), trk[i].reset);
    apb_write(track_addr(last, trk[i].offset), trk[i].reset);
  end
  for (int i = 0; i < FIR_TAPS; i++) begin
    apb_write(track_addr(last, R_FIR_COEF_BASE + 12'(4 * i)), 32'hFFFF_FC00 | (i * 37));
    apb_read_check(track_addr(last, R_FIR_COEF_BASE + 12'(4 * i)), i * 37);
  end

  // bit period range, and a refused write changes nothing
  apb_write(track_addr(0, R_TRK_BIT_PERIOD), 32'h0020_28F6);
  apb_read_check(track_addr(0, R_TRK_BIT_PERIOD), 32'h0020_28F6);
  apb_write(track_addr(0, R_TRK_BIT_PERIOD), 32'h00A0_0000);
  apb_read_check(track_addr(0, R_TRK_BIT_PERIOD), 32'h00A0_0000);
  apb_write_refused(track_addr(0, R_TRK_BIT_PERIOD), 32'h0020_28F5);
  apb_write_refused(track_addr(0, R_TRK_BIT_PERIOD), 32'h00A0_0001);
  apb_read_check(track_addr(0, R_TRK_BIT_PERIOD), 32'h00A0_0000);

  // refused addresses
  apb_read_refused(global_addr(R_GLB_ID) | 18'h1);
  apb_write_refused(track_addr(0, R_TRK_START_PHASE) | 18'h2, 32'h1234);
  apb_read_check(track_addr(0, R_TRK_START_PHASE), 32'h0);
  apb_read_refused(track_addr(0, 12'h01C));
  apb_read_refused(track_addr(0, 12'h0C0));
  apb_read_refused(track_addr(0, 12'h21C));
  apb_read_refused(track_addr(0, 12'h480));
  apb_read_refused(track_addr(0, 12'hFFC));
  apb_read_refused(global_addr(12'h01C));
  apb_read_refused(global_addr(12'h060));
  if (FIR_TAPS < MAX_FIR_TAPS) begin
    apb_read_refused(track_addr(0, R_FIR_COEF_BASE + 12'(4 * FIR_TAPS)));
    apb_write_refused(track_addr(0, R_FIR_COEF_BASE + 12'(4 * FIR_TAPS)), 32'h1);
  end
  if (NUM_LANES < 8) apb_read_refused({4'(NUM_LANES), 2'd0, R_TRK_CTRL});
  apb_read_refused({4'd10, 2'd0, R_TRK_CTRL});
  apb_read_refused({4'd15, 2'd0, R_TRK_CTRL});
  if (TRACKS_PER_LANE < 4) begin
    apb_read_refused({4'd0, 2'(TRACKS_PER_LANE), R_TRK_CTRL});
    apb_write_refused({4'd0, 2'(TRACKS_PER_LANE), R_TRK_CTRL}, 32'h1);
  end

  // commands read as zero, then the parameter store's stage and commit
  apb_write(track_addr(last, R_TRK_CTRL), 32'h0000_0702);
  apb_read_check(track_addr(last, R_TRK_CTRL), 32'h0000_0002);
  apb_write(track_addr(last, R_DET_STAGE_P1), 32'hFFFF_FF81);
  apb_write(track_addr(last, R_DET_STAGE_P2), 32'h0000_0042);
  apb_write(track_addr(last, R_DET_STAGE_ADD), 32'h0000_01F3);
  apb_write(track_addr(last, R_DET_STAGE_WEIGHT), 32'h0000_005D);
  apb_write(track_addr(last, R_DET_STAGE_TB0), 32'h0000_0E07);
  apb_write(track_addr(last, R_DET_STAGE_TB1), 32'h0000_0155);
  apb_read_check(track_addr(last, R_DET_STAGE_P1), 32'h81);
  apb_read_check(track_addr(last, R_DET_STAGE_ADD), 32'hF3);
  apb_read_check(track_addr(last, R_DET_STAGE_TB0), 32'h207);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 11)), 32'h0);
  apb_write(track_addr(last, R_DET_COMMIT), 32'd11);
  apb_read_check(track_addr(last, R_DET_COMMIT), 32'h0);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 11)), 32'h81);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 11 + 4)), 32'h42);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 11 + 8)), 32'hF3);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 11 + 12)), 32'h5D);
  apb_read_check(track_addr(last, R_DET_TB_BASE + 12'(4 * 22)), 32'h207);
  apb_read_check(track_addr(last, R_DET_TB_BASE + 12'(4 * 23)), 32'h155);
  apb_read_check(track_addr(last, R_DET_CTX_BASE + 12'(16 * 10)), 32'h0);
  apb_read_check(track_addr(0, R_DET_CTX_BASE + 12'(16 * 11)), 32'h0);
  apb_write(track_addr(last, R_TRK_CTRL), 32'h0);

  // one AFE update per track after reset, and one after a code change
  for (int g = 0; g < NT; g++)
    check(afe_updates[g] >= 1, $sformatf("no AFE update of track %0d after reset", g));
  apb_write(track_addr(last, R_AGC_CFG), 32'h0093_0100);
  apb_write(track_addr(last, R_FE_DC), 32'h0000_6A05);
  idle(8);
  check(afe_last_vga[last] == 8'h93, $sformatf(
        "AFE VGA code %02h of track %0d", afe_last_vga[last], last));
  check(afe_last_ofs[last] == 5, $sformatf(
        "AFE offset code %0d of track %0d", afe_last_ofs[last], last));

  // a saturated sample with its event, counter, status and interrupt
  apb_write(track_addr(last, R_TRK_IRQ_ENABLE), 32'h1);
  apb_write(track_addr(last, R_TRK_CTRL), 32'h1);
  idle(40);
  check(irq == 1'b0, "irq before any event");
  chan[last].add_clip(current_frame() + 4, -128);
  idle(60);
  apb_read_check(track_addr(last, R_TRK_IRQ_STATUS), 32'h1, 32'h1);
  apb_read_check(track_addr(last, R_COUNT_BASE + 12'(4 * EVT_SAT)), 32'h1);
  check(irq == 1'b1, "irq low with an enabled status bit set");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 1 << (last / TRACKS_PER_LANE));
  apb_write(track_addr(last, R_TRK_IRQ_STATUS), 32'h0);
  apb_read_check(track_addr(last, R_TRK_IRQ_STATUS), 32'h1, 32'h1);
  apb_write(track_addr(last, R_TRK_IRQ_STATUS), 32'h1);
  apb_read_check(track_addr(last, R_TRK_IRQ_STATUS), 32'h0, 32'h1);
  idle(2);
  check(irq == 1'b0, "irq still high after the status bit was cleared");
  apb_read_check(track_addr(last, R_COUNT_BASE + 12'(4 * EVT_SAT)), 32'h1);
  apb_write(track_addr(last, R_COUNT_BASE + 12'(4 * EVT_SAT)), 32'h5);
  apb_read_check(track_addr(last, R_COUNT_BASE + 12'(4 * EVT_SAT)), 32'h0);
  apb_read_check(track_addr(last, R_TRK_STATUS), 32'h1, 32'h1);
  apb_write(track_addr(last, R_TRK_CTRL), 32'h0);
  apb_read_check(track_addr(last, R_TRK_STATUS), 32'h0, 32'h1);
endtask
