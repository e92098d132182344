// Tests of the statistics engine and the error-rate runs, included in rft_tb_top

int stat_fd;
int stat_fd_reads;
int stat_train_words[NT];
int stat_hold_words[NT];
int stat_train_errors[NT];
int stat_lfsr[NT];
int stat_singular[NT];
// cycle of a slot's first training word, and its store writes and SINGULAR
// events before it
longint stat_first_train[NT];
int stat_early_jobs[NT];
bit stat_dumping;
int stat_port_train;
real stat_jitter;

localparam int StatMinCount = 8;
localparam int StatTargetMu = 10;

// Lane whose engine the tests watch, 0 unless the test line defines
// STAT_LANE, and its first global track
`ifdef STAT_LANE
localparam int StatLane = `STAT_LANE;
`else
localparam int StatLane = 0;
`endif
localparam int StatBase = StatLane * TRACKS_PER_LANE;

int stat_freeze_train[NT];
int stat_freeze_data[NT];

// Decision words out of framing, the words at the engine's port, store
// writes and SINGULAR events of the watched lane, with tracks as slots
task automatic stat_monitor();
`ifdef RFT_TB_PORTS_ONLY
  $fatal(1, "the statistics tests read internal streams, which a gate-level run lacks");
`else
  forever begin
    @(posedge clk);
    if (rst_n && !in_reset) begin
      if (u_dut.g_lane[StatLane].u_lane.frm_dec_valid) begin
        automatic int g = int'(u_dut.g_lane[StatLane].u_lane.frm_track);
        automatic bit train = u_dut.g_lane[StatLane].u_lane.frm_train;
        automatic bit known = u_dut.g_lane[StatLane].u_lane.frm_train_bit;
        automatic bit hold = u_dut.g_lane[StatLane].u_lane.frm_hold;
        stat_line($sformatf(
                  "w %0d %0d %0d %0d %0d %0d %0d %0d",
                  cycle,
                  g,
                  u_dut.g_lane[StatLane].u_lane.frm_bit,
                  $signed(
                      u_dut.g_lane[StatLane].u_lane.frm_y
                  ),
                  u_dut.g_lane[StatLane].u_lane.frm_flags,
                  train,
                  known,
                  hold
                  ));
        if (g < TRACKS_PER_LANE) begin
          automatic bit frozen = u_dut.g_lane[StatLane].u_lane.frm_flags[FLAG_FREEZE];
          if (train) stat_train_words[g]++;
          if (train && stat_first_train[g] < 0) stat_first_train[g] = cycle;
          if (hold) stat_hold_words[g]++;
          if (frozen && train) stat_freeze_train[g]++;
          if (frozen && !train && !hold) stat_freeze_data[g]++;
          // the burst restarts its sequence after every word outside it
          if (train || hold) begin
            bit [6:0] lfsr = 7'(stat_lfsr[g]);
            if (known != lfsr[6]) stat_train_errors[g]++;
            stat_lfsr[g] = int'({lfsr[5:0], lfsr[6] ^ lfsr[5]});
          end else begin
            stat_lfsr[g] = 7'h7F;
          end
        end
      end
      // the words that the engine's own port takes, for a diagnosis
      if (u_dut.g_lane[StatLane].u_lane.u_stat.frm_valid) begin
        automatic bit engine_train = u_dut.g_lane[StatLane].u_lane.u_stat.frm_train;
        stat_line($sformatf(
                  "p %0d %0d %0d %0d %0d %0d %0d %0d",
                  cycle,
                  u_dut.g_lane[StatLane].u_lane.u_stat.frm_track,
                  u_dut.g_lane[StatLane].u_lane.u_stat.frm_bit,
                  $signed(
                      u_dut.g_lane[StatLane].u_lane.u_stat.frm_y
                  ),
                  u_dut.g_lane[StatLane].u_lane.u_stat.frm_flags,
                  engine_train,
                  u_dut.g_lane[StatLane].u_lane.u_stat.frm_train_bit,
                  u_dut.g_lane[StatLane].u_lane.u_stat.frm_hold
                  ));
        if (engine_train) stat_port_train++;
      end
      if (u_dut.g_lane[StatLane].u_lane.u_stat.stat_event[EVT_SINGULAR]) begin
        automatic int g = int'(u_dut.g_lane[StatLane].u_lane.u_stat.stat_event_track);
        stat_line($sformatf("e %0d %0d", cycle, g));
        if (g < TRACKS_PER_LANE) stat_singular[g]++;
        if (g < TRACKS_PER_LANE && stat_first_train[g] < 0) stat_early_jobs[g]++;
      end
      if (u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_we) begin
        // Copied into variables of the port widths first, because Verilator
        // leaves stale upper bits in $signed of a hierarchical port here.
        automatic logic signed [PRED_W-1:0] p1 = u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_p1;
        automatic logic signed [PRED_W-1:0] p2 = u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_p2;
        automatic logic signed [  TB_W-1:0] tb0 = u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_tb0;
        automatic logic signed [  TB_W-1:0] tb1 = u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_tb1;
        if (stat_first_train[u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_track] < 0)
          stat_early_jobs[u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_track]++;
        stat_line($sformatf(
                  "s %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  cycle,
                  u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_track,
                  u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_ctx,
                  p1,
                  p2,
                  u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_add,
                  u_dut.g_lane[StatLane].u_lane.u_stat.stat_ps_weight,
                  tb0,
                  tb1
                  ));
      end
    end
  end
`endif
endtask

// The dumps of the engine are opened on first use, so that every other test
// leaves no file behind
function automatic void stat_line(string text);
  if (!dump_on || !stat_dumping) return;
  if (stat_fd == 0) stat_fd = $fopen({case_dir, $sformatf("/stat_l%0d.txt", StatLane)}, "w");
  $fdisplay(stat_fd, "%s", text);
endfunction

function automatic void stat_clear_counts();
  for (int g = 0; g < NT; g++) begin
    stat_train_words[g] = 0;
    stat_hold_words[g] = 0;
    stat_train_errors[g] = 0;
    stat_lfsr[g] = 7'h7F;
    stat_singular[g] = 0;
    stat_first_train[g] = -1;
    stat_early_jobs[g] = 0;
    stat_freeze_train[g] = 0;
    stat_freeze_data[g] = 0;
  end
  stat_port_train = 0;
endfunction

function automatic logic [31:0] stat_cfg_value(bit ctx_en, bit tgt_en, int k, int min_count);
  logic [31:0] value = 0;
  value[F_STAT_CTX_EN] = ctx_en;
  value[F_STAT_TGT_EN] = tgt_en;
  value[F_STAT_K+:4] = 4'(k);
  value[F_STAT_TGT_MU+:4] = 4'(StatTargetMu);
  value[F_STAT_MIN_COUNT+:6] = 6'(min_count);
  return value;
endfunction

function automatic logic [31:0] stat_ctrl_value(int g, bit hold);
  logic [31:0] value = 0;
  value[F_CTRL_ENABLE] = enabled_now[g];
  value[F_CTRL_EUCLID] = euclid[g];
  value[F_CTRL_ADAPT_HOLD] = hold;
  value[F_CTRL_DC_LOOP_EN] = dc_loop[g];
  return value;
endfunction

// Context reset, then the engine on. Software resets the contexts before it
// sets CTX_EN, because the store itself resets to zero.
task automatic stat_start(int g, bit tgt_en, int k, int min_count);
  logic [31:0] ctrl = stat_ctrl_value(g, 1'b0);
  ctrl[F_CTRL_CTX_RESET] = 1'b1;
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  apb_write(track_addr(g, R_STAT_CFG), stat_cfg_value(1'b1, tgt_en, k, min_count));
endtask

task automatic stat_hold(int g);
  apb_write(track_addr(g, R_TRK_CTRL), stat_ctrl_value(g, 1'b1));
endtask

// Every context and branch constant of a track over the register port, for
// the comparison with the model
task automatic stat_read_store(int g);
  logic [31:0] value;
  if (dump_on && stat_fd_reads == 0) stat_fd_reads = $fopen({case_dir, "/stat_reads.txt"}, "w");
  for (int c = 0; c < NUM_CTX; c++) begin
    for (int field = 0; field < 4; field++) begin
      apb_read(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 4 * field)), value);
      if (stat_fd_reads != 0)
        $fdisplay(stat_fd_reads, "%0d %0d ctx %0d %0d %0d", cycle, g - StatBase, c, field, value);
    end
  end
  for (int b = 0; b < 2 * NUM_CTX; b++) begin
    apb_read(track_addr(g, R_DET_TB_BASE + 12'(4 * b)), value);
    if (stat_fd_reads != 0)
      $fdisplay(stat_fd_reads, "%0d %0d tb %0d 0 %0d", cycle, g - StatBase, b, value);
  end
  apb_read(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SINGULAR)), value);
  if (stat_fd_reads != 0)
    $fdisplay(stat_fd_reads, "%0d %0d count %0d 0 %0d", cycle, g - StatBase, EVT_SINGULAR, value);
  checks++;
endtask

task automatic stat_close();
  if (stat_fd != 0) $fclose(stat_fd);
  if (stat_fd_reads != 0) $fclose(stat_fd_reads);
  stat_fd = 0;
  stat_fd_reads = 0;
endtask

// DELTA_SHIFT of DET_CFG for the next phases, or the set-up's own when negative
int stat_delta_shift = -1;

// T1 of DET_TARGET moved by this much from the designed target, so that the
// target adaptation has an error to remove
int stat_target_detune = 0;

// The phase start of the other tests, with the media settings and the
// engine's start placed between the track set-up and the enables
task automatic stat_start_phase(bit engine, bit tgt_en, int k, int min_count);
  longint limit;
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (enabled_now[g]) apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    enabled_now[g] = 1'b0;
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleData) configure_track(g);
    else if (role[g] == RoleNoise) configure_noise(g);
    if (role[g] == RoleOff) continue;
    if (role[g] == RoleData && stat_delta_shift >= 0)
      apb_write(track_addr(g, R_DET_CFG), 32'h0000_0580 | stat_delta_shift);
    if (role[g] == RoleData && stat_target_detune != 0)
      apb_write(track_addr(g, R_DET_TARGET), {
                8'h0, 8'(target[g][2]), 8'(target[g][1] + stat_target_detune), 8'(target[g][0])});
    if (stat_jitter > 0.0) begin
      chan[g].jitter = stat_jitter;
      chan[g].jitter_close = stat_jitter / 2.0;
      chan[g].width_noise = stat_jitter;
      chan[g].width_close = stat_jitter / 2.0;
    end
    if (engine) stat_start(g, tgt_en, k, min_count);
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] == RoleOff) continue;
    enable_track(g);
    if (role[g] == RoleNoise) chan[g].start_grid(run_frame[g], 0.0, 64'(seed) + 64'(g));
    if (role[g] == RoleData) place_sector(g, FirstCell + skew_bits[g]);
  end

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

// cycle after which the decision of a sector bit has reached the engine
function automatic longint stat_bit_cycle(int g, int sector_bit);
  return decision_cycle(g, first_cell[g] + sector_bit) + 16;
endfunction

// Training words must reach the engine's own port as they leave framing
function automatic void stat_check_port();
  int words = 0;
  for (int g = 0; g < TRACKS_PER_LANE; g++) words += stat_train_words[g];
  check(stat_port_train == words, $sformatf(
        "%0d training words reach the engine's port, %0d leave the framing unit",
        stat_port_train,
        words
        ));
endfunction

// Learned statistics: four tracks with a training burst and a data run in
// predictor mode, the engine with target adaptation, then every context read
// back with adaptation held
task automatic test_stat_learn(int k);
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) begin
    role[g] = RoleData;
    rate[g] = 50.0;
    euclid[g] = 1'b0;
    train_len[g] = 1024;
    codewords[g] = 48;
    start_reg[g] = (g * 7919) % 65536;
  end
  stat_start_phase(1'b1, 1'b1, k, StatMinCount);
  finish_phase();
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) begin
    int slot = g - StatBase;
    check(stat_train_words[slot] == train_len[g], $sformatf(
          "track %0d: %0d training words at a found position, %0d expected",
          g,
          stat_train_words[slot],
          train_len[g]
          ));
    check(stat_train_errors[slot] == 0, $sformatf(
          "track %0d: %0d training bits differ from the burst", g, stat_train_errors[slot]));
    stat_hold(g);
  end
  stat_check_port();
  idle(400);
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) stat_read_store(g);
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
endtask

// FREEZE in the training burst and in data: an asperity inside track 0's
// burst and a dropout inside track 1's data, with the engine and target
// adaptation on every track. The frozen words must reach the engine, and
// the model, which adapts on no word with FREEZE on y_k, y_k-1 or y_k-2,
// must give the store read back at the end. The scoreboard does not judge
// the two hit tracks, whose bits the events may spoil.
task automatic test_stat_freeze();
  int asperity = StatBase;
  int faded = StatBase + 1;
  int frame;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) begin
    role[g] = RoleData;
    rate[g] = 50.0;
    euclid[g] = 1'b0;
    train_len[g] = 1024;
    codewords[g] = 24;
    start_reg[g] = (g * 6151 + seed) % 65536;
  end
  dropout_count[faded] = 64;
  stat_start_phase(1'b1, 1'b1, 6, StatMinCount);
  sb.expect_lenient(asperity);
  sb.expect_lenient(faded);
  frame = int'($floor(cell_time(asperity, sector[asperity].train_start + 400)));
  chan[asperity].add_asperity(real'(frame), 70.0, 120.0);
  chan[faded].add_dropout(real'(frame_at_bit(faded, 8, 8)), 220.0, 0.97);
  finish_phase();
  check(stat_freeze_train[0] > 0, $sformatf(
        "track %0d: no training word with FREEZE from the asperity in its burst", asperity));
  check(stat_freeze_data[1] > 0, $sformatf(
        "track %0d: no data word with FREEZE from the dropout", faded));
  for (int slot = 2; slot < TRACKS_PER_LANE; slot++)
    check(stat_freeze_train[slot] == 0 && stat_freeze_data[slot] == 0, $sformatf(
          "track %0d: FREEZE without an event", StatBase + slot));
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) begin
    check(
        stat_train_words[g-StatBase] == train_len[g], $sformatf(
        "track %0d: %0d training words, %0d expected", g, stat_train_words[g-StatBase], train_len[g]
        ));
    stat_hold(g);
  end
  stat_check_port();
  idle(400);
  for (int g = StatBase; g < StatBase + TRACKS_PER_LANE; g++) stat_read_store(g);
  $display("freeze: %0d frozen training words on track %0d, %0d frozen data words on track %0d",
           stat_freeze_train[0], asperity, stat_freeze_data[1], faded);
endtask

// Empty contexts: a short burst is all the engine learns from, so every
// solved context rests on a handful of updates from an empty start
task automatic test_stat_empty();
  longint hold_at;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    role[g] = RoleData;
    rate[g] = 50.0;
    euclid[g] = 1'b0;
    train_len[g] = 240;
    codewords[g] = 2;
    start_reg[g] = (g * 4099) % 65536;
  end
  stat_start_phase(1'b1, 1'b0, 10, StatMinCount);
  hold_at = 0;
  for (int g = 0; g < TRACKS_PER_LANE; g++)
    if (stat_bit_cycle(g, sector[g].train_start + train_len[g]) > hold_at)
      hold_at = stat_bit_cycle(g, sector[g].train_start + train_len[g]);
  wait_until(hold_at);
  for (int g = 0; g < TRACKS_PER_LANE; g++) stat_hold(g);
  finish_phase();
  for (int g = 0; g < TRACKS_PER_LANE; g++) stat_read_store(g);
endtask

// A missed sync mark: track 1 flywheels from the end of its sync window
// through the training burst, which must teach nothing. Track 0 finds its
// mark and learns from the same burst.
task automatic test_stat_hold();
  longint hold_at;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  for (int g = 0; g < 2; g++) begin
    role[g] = RoleData;
    rate[g] = 50.0;
    euclid[g] = 1'b0;
    train_len[g] = 2048;
    codewords[g] = 1;
    window_auto[g] = 1'b1;
    start_reg[g] = (g * 6007) % 65536;
  end
  corrupt_sync[1] = 1'b1;
  stat_start_phase(1'b1, 1'b0, 10, 40);
  sb.expect_unsync(1, 0, 0);
  hold_at = 0;
  for (int g = 0; g < 2; g++)
    if (stat_bit_cycle(g, sector[g].position(0, 63)) > hold_at)
      hold_at = stat_bit_cycle(g, sector[g].position(0, 63));
  wait_until(hold_at);
  for (int g = 0; g < 2; g++) stat_hold(g);
  finish_phase();
  check(stat_train_words[0] == train_len[0] && stat_hold_words[0] == 0, $sformatf(
        "track 0: %0d training and %0d held words, expected %0d and 0",
        stat_train_words[0],
        stat_hold_words[0],
        train_len[0]
        ));
  check(stat_train_words[1] == 0 && stat_hold_words[1] == train_len[1], $sformatf(
        "track 1: %0d training and %0d held words, expected 0 and %0d",
        stat_train_words[1],
        stat_hold_words[1],
        train_len[1]
        ));
  for (int g = 0; g < 2; g++) begin
    check(stat_train_errors[g] == 0, $sformatf(
          "track %0d: %0d training bits differ from the burst", g, stat_train_errors[g]));
    stat_read_store(g);
  end
endtask

// Target (127, 127, 0) on the quiet media after a sector: s is 0 or
// +-254, so each residual is either the small media noise about zero or
// clipped to exactly +-127. A context whose r_k-1 or r_k-2 is clipped comes
// to an empty variance and is singular, so it keeps its last solve. A target
// with a third tap would leave residuals near the clip with little spread,
// whose covariances the chapter leaves to rounding. The engine starts with
// the sector but is held through it, because a track adapts only after a
// training burst. The sector's short burst therefore arms the tracks, and
// the engine learns nothing until the hold is released on the quiet media.
task automatic test_stat_singular();
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    role[g] = RoleData;
    rate[g] = 50.0;
    euclid[g] = 1'b0;
    train_len[g] = 64;
  end
  stat_start_phase(1'b1, 1'b0, 6, StatMinCount);
  for (int g = 0; g < TRACKS_PER_LANE; g++) stat_hold(g);
  finish_phase();
  for (int g = 0; g < TRACKS_PER_LANE; g++) apb_write(track_addr(g, R_DET_TARGET), 32'h0000_7F7F);
  // the sector's last bits are still in the detector
  idle(1000);
  for (int g = 0; g < TRACKS_PER_LANE; g++)
    apb_write(track_addr(g, R_TRK_CTRL), stat_ctrl_value(g, 1'b0));
  idle(6000);
  for (int g = 0; g < TRACKS_PER_LANE; g++) stat_hold(g);
  idle(400);
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    check(stat_singular[g] > 0, $sformatf("track %0d: no SINGULAR event", g));
    stat_read_store(g);
  end
endtask

// Context reset of track 1 in mid-sector, after a run without it. The
// lane-mates must decide exactly as in the run without the reset.
task automatic test_stat_ctx_reset();
  int unsigned reference[NT][$];
  int          g = 1;
  for (int run = 0; run < 2; run++) begin
    if (run > 0) begin
      apply_reset(6);
      sb.restart_stream();
    end
    clear_plan();
    stat_clear_counts();
    stat_dumping = 1'b1;
    for (int t = 0; t < NT; t++) sectors_done[t] = 0;
    for (int t = 0; t < TRACKS_PER_LANE; t++) begin
      role[t] = RoleData;
      rate[t] = 50.0;
      euclid[t] = 1'b0;
      train_len[t] = 512;
      codewords[t] = 24;
      start_reg[t] = (t * 4321) % 65536;
    end
    stat_start_phase(1'b1, 1'b1, 6, StatMinCount);
    if (run == 1) begin
      logic [31:0] ctrl = stat_ctrl_value(g, 1'b0);
      wait_until(stat_bit_cycle(g, sector[g].position(12, 0)));
      ctrl[F_CTRL_CTX_RESET] = 1'b1;
      apb_write(track_addr(g, R_TRK_CTRL), ctrl);
    end
    finish_phase();
    for (int t = 0; t < TRACKS_PER_LANE; t++) begin
      int keep = first_cell[t] + sector[t].position(codewords[t] - 1, 64) + det_delay[t];
      while (decision_log[t].size() > keep) void'(decision_log[t].pop_back());
      if (run == 0) begin
        reference[t] = decision_log[t];
      end else if (t != g) begin
        int first = first_difference(decision_log[t], reference[t]);
        check(first < 0, $sformatf(
              "track %0d decides differently from decision %0d on after a context reset of track %0d",
              t,
              first,
              g
              ));
      end
    end
    for (int t = 0; t < TRACKS_PER_LANE; t++) stat_hold(t);
    idle(400);
    for (int t = 0; t < TRACKS_PER_LANE; t++) stat_read_store(t);
  end
endtask

// Track 1 with the engine running three times, its lane-mates carrying data,
// noise and nothing, all with the engine on. Its decisions must match exactly.
task automatic test_stat_isolation();
  int          g = 1;
  int unsigned reference[$];
  string       names    [3] = '{"data", "noise", "nothing"};
  for (int run = 0; run < 3; run++) begin
    int keep;
    if (run > 0) begin
      apply_reset(6);
      sb.restart_stream();
    end
    clear_plan();
    stat_clear_counts();
    stat_dumping = 1'b1;
    for (int t = 0; t < NT; t++) sectors_done[t] = 0;
    for (int t = 0; t < TRACKS_PER_LANE; t++) begin
      role[t] = (t == g) ? RoleData : (run == 0) ? RoleData : (run == 1) ? RoleNoise : RoleOff;
      rate[t] = 50.0;
      euclid[t] = 1'b0;
      train_len[t] = 512;
      codewords[t] = 16;
      start_reg[t] = (t * 4321) % 65536;
    end
    stat_start_phase(1'b1, 1'b1, 6, StatMinCount);
    finish_phase();
    keep = first_cell[g] + sector[g].position(codewords[g] - 1, 64) + det_delay[g];
    while (decision_log[g].size() > keep) void'(decision_log[g].pop_back());
    if (run == 0) begin
      reference = decision_log[g];
      check(reference.size() > 0, "no decisions of the isolated track");
    end else begin
      int first = first_difference(decision_log[g], reference);
      check(first < 0, $sformatf(
            "track %0d with the engine on decides differently from decision %0d on with lane-mates carrying %s",
            g,
            first,
            names[run]
            ));
    end
    stat_hold(g);
    idle(400);
    stat_read_store(g);
  end
endtask

// Silence before the sector. The lane's first track runs with its loops off
// and the dropout detector off (DO_THRESH 0), so the +lead bits (56 if not
// given) between its enable and its sector reach the engine as ADC samples
// of 0 with no FREEZE. At 56 bits the silence holds more than MIN_COUNT
// words of one context. The channel is the sampled target (32, 0, -5),
// sampled at the cell centres, with data-dependent coloured noise of
// +lead_noise codes (2.0) and +rate Mb/s (50). DET_TARGET is
// (32, -4, +lead_t2), with T2 -5 if not given, and after a context reset
// the engine runs with CTX_EN, K 7 and MIN_COUNT 52, and with TGT_EN at
// TGT_MU +tgt_mu when that is given. The sector has a 133-bit preamble, a
// 1,038-bit training burst and nine codewords. No word before the burst
// may adapt, so no context is solved and no SINGULAR is raised before the
// first training word, every row must read as written after a found sync
// mark, and the store must match the model's.
localparam int LeadChannel[3] = '{32, 0, -5};

task automatic test_stat_lead_silence();
  rft_tb_eqdesign        eq_design = new();
  real                   pulse             [][];
  logic           [31:0] ctrl;
  logic           [31:0] value = 0;
  int                    g = StatBase;
  int                    lead;
  int                    t2;
  int                    mu;
  bit                    tgt_en;
  longint                limit;
  real                   bit_rate;
  real                   sigma;
  if (!$value$plusargs("lead=%d", lead)) lead = 56;
  if (!$value$plusargs("lead_noise=%f", sigma)) sigma = 2.0;
  if (!$value$plusargs("rate=%f", bit_rate)) bit_rate = 50.0;
  if (!$value$plusargs("lead_t2=%d", t2)) t2 = -5;
  tgt_en = $value$plusargs("tgt_mu=%d", mu);
  if (!tgt_en) mu = StatTargetMu;
  check(lead >= FirstCell, $sformatf("a lead of %0d bits is shorter than %0d", lead, FirstCell));
  if (lead < FirstCell) return;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  role[g] = RoleData;
  rate[g] = bit_rate;
  euclid[g] = 1'b0;
  phase[g] = 0.5;
  train_len[g] = 1038;
  codewords[g] = 9;
  skew_bits[g] = lead - FirstCell;
  start_reg[g] = int'((64'(seed) * 4099 + 17) % 65536);
  plain_preamble[g] = 133;
  chan[g].sampled_target = 1'b1;
  foreach (chan[g].sampled_taps[i])
    chan[g].sampled_taps[i] = real'(LeadChannel[i]) / real'(LeadChannel[0]);
  chan[g].amp = real'(LeadChannel[0]);

  sb.new_phase();
  for (int t = 0; t < NT; t++) begin
    if (enabled_now[t]) apb_write(track_addr(t, R_TRK_CTRL), 32'h0);
    enabled_now[t] = 1'b0;
  end
  configure_track(g);

  // equalizer for the channel, and the detector's own target
  pulse = new[rft_tb_eqdesign::Phases];
  foreach (pulse[m]) begin
    real mu_phase = (real'(m) + 0.5) / real'(rft_tb_eqdesign::Phases);
    pulse[m] = new[2 * rft_tb_eqdesign::Span + 1];
    foreach (pulse[m][j])
    pulse[m][j] = chan[g].pulse_interpolated(real'(j - rft_tb_eqdesign::Span) + phase[g], mu_phase);
  end
  eq_design.solve_for_target(pulse, FIR_TAPS, LeadChannel, 0.003 * chan[g].amp * chan[g].amp,
                             design_cursor(g));
  det_delay[g] = eq_design.delay;
  target[g] = '{LeadChannel[0], -4, t2};
  for (int i = 0; i < FIR_TAPS; i++)
    apb_write(track_addr(g, R_FIR_COEF_BASE + 12'(4 * i)), eq_design.coef[i] & 32'h3FF);
  apb_write(track_addr(g, R_DET_TARGET), {8'h0, 8'(target[g][2]), 8'(target[g][1]), 8'(target[g][0])
            });
  apb_write(track_addr(g, R_FE_DROPOUT), {12'h0, 4'h4, 8'(dropout_count[g]), 8'h00});

  // noise rides on the written bits only, so the lead-in stays at code 0
  chan[g].noise = 0.0;
  chan[g].symbol_sigma = sigma;
  chan[g].symbol_colour = 0.5;
  chan[g].symbol_edge_gain = 1.5;

  ctrl = stat_ctrl_value(g, 1'b0);
  ctrl[F_CTRL_CTX_RESET] = 1'b1;
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  value[F_STAT_CTX_EN] = 1'b1;
  value[F_STAT_TGT_EN] = tgt_en;
  value[F_STAT_K+:4] = 4'd7;
  value[F_STAT_TGT_MU+:4] = 4'(mu);
  value[F_STAT_MIN_COUNT+:6] = 6'd52;
  apb_write(track_addr(g, R_STAT_CFG), value);

  enable_track(g);
  place_sector(g, FirstCell + skew_bits[g]);
  limit = cycle + 400;
  while (!run_seen[g] && cycle < limit) @(posedge clk);
  check(run_seen[g], $sformatf("track %0d sends no front-end word after it was enabled", g));
  deadline = decision_cycle(g, first_cell[g] + sector[g].bits.size()) + 4000;
  $display("lead_silence: %0d bits before the sector, DET_TARGET (%0d, %0d, %0d), TGT_EN %0d",
           first_cell[g], target[g][0], target[g][1], target[g][2], tgt_en);
  finish_phase();

  apb_read_check(count_addr(g, EVT_SYNC_FOUND), 32'h1);
  check(stat_early_jobs[g-StatBase] == 0, $sformatf(
        "track %0d: %0d store writes or SINGULAR events before the first training word",
        g,
        stat_early_jobs[g-StatBase]
        ));
  check(stat_train_words[g-StatBase] == train_len[g], $sformatf(
        "track %0d: %0d training words at a found position, %0d expected",
        g,
        stat_train_words[g-StatBase],
        train_len[g]
        ));
  check(stat_train_errors[g-StatBase] == 0, $sformatf(
        "track %0d: %0d training bits differ from the burst", g, stat_train_errors[g-StatBase]));
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  stat_hold(g);
  stat_check_port();
  // A target commit can still follow the hold, at the next wrap of the bit
  // counter, so the read-back waits for that wrap and the refresh after it.
  idle(tgt_en ? int'(256.0 * chan[g].bit_period) * FRAME_LEN + 1000 : 400);
  stat_read_store(g);
  $display("lead_silence: %0d segments, %0d bit errors, %0d early store writes or SINGULAR events",
           sb.segments, sb.bit_errors, stat_early_jobs[g-StatBase]);
endtask

// Error-rate run: every track of the lane reads sectors of one training
// burst and +ber_cw codewords, with transition jitter and width noise of
// +ber_jitter bits rms, until +ber_bits bits per track are written. The
// detector uses the engine's contexts, or the Euclidean metric with
// +ber_euclid=1. Bit errors are counted, and ber.py compares the rates.
// +ber_setting=FILE takes the jitter from FILE in the test folder, where
// the calibration of make ber puts it.
//
// The metric counts 32 units per nat of log-likelihood, so DELTA_SHIFT = 5
// gives one reliability step per nat and saturates at 15 nats. At the set-up's
// shift of 2 nearly every decision at a rate near 1e-3 carries 15, and the
// rate per reliability value could not be judged.
task automatic test_stat_ber();
  int total_bits;
  int cw;
  int written;
  bit euclid_run;
  string setting;
  if (!$value$plusargs("ber_bits=%d", total_bits)) total_bits = 60000;
  if (!$value$plusargs("ber_cw=%d", cw)) cw = 1000;
  if ($value$plusargs("ber_setting=%s", setting)) begin
    int fd = $fopen({case_dir, "/", setting}, "r");
    int found = 0;
    if (fd != 0) begin
      found = $fscanf(fd, "%f", stat_jitter);
      $fclose(fd);
    end
    check(found == 1 && stat_jitter > 0.0, $sformatf(
          "no jitter setting in %s of the test folder (make ber-cal writes it)", setting));
    if (found != 1 || stat_jitter <= 0.0) return;
  end else if (!$value$plusargs("ber_jitter=%f", stat_jitter)) begin
    stat_jitter = 0.06;
  end
  euclid_run = $test$plusargs("ber_euclid");
  if (!$value$plusargs("ber_delta_shift=%d", stat_delta_shift)) stat_delta_shift = 5;
  stat_dumping = 1'b0;
  if (dump_on) begin
    int fd = $fopen({case_dir, "/ber_plan.txt"}, "w");
    $fdisplay(fd, "%0d %.4f", total_bits, stat_jitter);
    $fclose(fd);
  end
  written = 0;
  for (int phase_index = 0; written < total_bits; phase_index++) begin
    clear_plan();
    for (int g = 0; g < TRACKS_PER_LANE; g++) begin
      role[g] = RoleData;
      rate[g] = 65.0;
      euclid[g] = euclid_run;
      train_len[g] = 1024;
      codewords[g] = cw;
      start_reg[g] = (g * 7919 + phase_index * 101) % 65536;
    end
    stat_start_phase(!euclid_run && phase_index == 0, 1'b0, 8, StatMinCount);
    sb.count_bit_errors = 1'b1;
    finish_phase();
    // the postamble's last decisions, for the alignment of the dumps
    idle(3000);
    written += 64 * cw;
  end
  $display("ber: %0d codeword bits per track, %0d bit errors in all", written, sb.bit_errors);
endtask

// Register commits raced against target refreshes. DET_TARGET starts 8 away
// from the designed target in T1, so the target of track 0 commits every
// few hundred bits as the adaptation removes the error.
// After each commit, which starts a refresh, one context (3 to 15, read in a
// later refresh turn) gets DET_COMMIT requests back to back for 800 cycles,
// so that some reach the store in the refresh's read cycle of that context.
// Episodes alternate between commits that keep P1 and P2, which the refresh
// must move, and commits that change P1, which it must leave alone. The
// model decides every store write and the final store, and it must have seen
// both outcomes.
bit stat_race_stop;
bit stat_race_busy;
int stat_race_episodes;

task automatic stat_race_commits(int g);
  logic [255:0] last;
`ifdef RFT_TB_PORTS_ONLY
  $fatal(1, "the race test reads the engine's target, which a gate-level run lacks");
`else
  last = 256'(u_dut.g_lane[StatLane].u_lane.u_stat.stat_target);
  while (!stat_race_stop) begin
    @(posedge clk);
    if (256'(u_dut.g_lane[StatLane].u_lane.u_stat.stat_target) !== last) begin
      int context_index = 3 + (stat_race_episodes * 5) % 13;
      bit keep_taps = (stat_race_episodes % 2) == 0;
      longint burst_end = cycle + 800;
      int ideal[2];
      int requests = 0;
      last = 256'(u_dut.g_lane[StatLane].u_lane.u_stat.stat_target);
      stat_race_busy = 1'b1;
      // the context's Euclidean-equivalent values, so that decoding stays sane
      for (int d = 0; d < 2; d++) begin
        int b = 2 * context_index + d;
        ideal[d] = (b[4] ? target[g][0] : -target[g][0]) + (b[3] ? target[g][1] : -target[g][1])
            + (b[2] ? target[g][2] : -target[g][2]);
      end
      apb_write(track_addr(g, R_DET_STAGE_P1), 32'h0);
      apb_write(track_addr(g, R_DET_STAGE_P2), 32'h0);
      apb_write(track_addr(g, R_DET_STAGE_ADD), euclid_add(8, 5));
      apb_write(track_addr(g, R_DET_STAGE_WEIGHT), 32'h58);
      apb_write(track_addr(g, R_DET_STAGE_TB0), ideal[0] & 32'h3FF);
      apb_write(track_addr(g, R_DET_STAGE_TB1), ideal[1] & 32'h3FF);
      while (cycle < burst_end && !stat_race_stop) begin
        if (!keep_taps)
          apb_write(track_addr(g, R_DET_STAGE_P1), (requests % 2 != 0) ? 32'd1 : 32'hFF);
        apb_write(track_addr(g, R_DET_COMMIT), context_index);
        requests++;
      end
      stat_race_episodes++;
      stat_race_busy = 1'b0;
      last = 256'(u_dut.g_lane[StatLane].u_lane.u_stat.stat_target);
    end
  end
`endif
endtask

task automatic test_stat_race();
  int g = StatBase;
  clear_plan();
  stat_clear_counts();
  stat_dumping = 1'b1;
  role[g] = RoleData;
  rate[g] = 50.0;
  euclid[g] = 1'b0;
  train_len[g] = 1024;
  codewords[g] = 64;
  start_reg[g] = (g * 4099 + seed) % 65536;
  stat_target_detune = 8;
  stat_start_phase(1'b1, 1'b1, 6, StatMinCount);
  stat_target_detune = 0;
  stat_race_stop = 1'b0;
  stat_race_busy = 1'b0;
  stat_race_episodes = 0;
  sb.count_bit_errors = 1'b1;
  fork
    stat_race_commits(g);
  join_none
  finish_phase();
  stat_race_stop = 1'b1;
  while (stat_race_busy) @(posedge clk);
  check(
      stat_race_episodes >= 4, $sformatf(
      "track %0d: %0d target commits with a register commit burst, 4 wanted", g, stat_race_episodes
      ));
  if (dump_on) begin
    int fd = $fopen({case_dir, "/stat_races.txt"}, "w");
    $fdisplay(fd, "moved kept");
    $fclose(fd);
  end
  stat_hold(g);
  idle(400);
  stat_read_store(g);
  $display("race: %0d commit bursts", stat_race_episodes);
endtask

// Post-processor words of lane 0: a codeword that holds an ERASE or FREEZE
// decision must never leave corrected
int ppp_flagged_failed;
int ppp_flagged_kept;
int ppp_corrected;
bit ppp_flagged[NT];

task automatic ppp_erase_monitor();
`ifdef RFT_TB_PORTS_ONLY
  $fatal(1, "the erasure test reads the post-processor's words, which a gate-level run lacks");
`else
  forever begin
    @(posedge clk);
    if (rst_n && !in_reset && u_dut.g_lane[0].u_lane.ppp_valid) begin
      automatic int slot = int'(u_dut.g_lane[0].u_lane.ppp_track);
      automatic logic [3:0] flags = u_dut.g_lane[0].u_lane.ppp_flags;
      automatic logic [1:0] parity = u_dut.g_lane[0].u_lane.ppp_parity;
      if (u_dut.g_lane[0].u_lane.ppp_bitpos == 6'd0) ppp_flagged[slot] = 1'b0;
      if (flags[FLAG_ERASE] || flags[FLAG_FREEZE]) ppp_flagged[slot] = 1'b1;
      if (u_dut.g_lane[0].u_lane.ppp_bitpos == 6'd63) begin
        if (ppp_flagged[slot]) begin
          check(parity != PAR_CORRECTED, $sformatf(
                "track %0d row %0d: a codeword with an erased or frozen decision left corrected",
                slot,
                u_dut.g_lane[0].u_lane.ppp_row
                ));
          if (parity == PAR_FAIL) ppp_flagged_failed++;
          else ppp_flagged_kept++;
        end else if (parity == PAR_CORRECTED) begin
          ppp_corrected++;
        end
      end
    end
  end
`endif
endtask

// Asperities inside codewords of every track of lane 0 at a noise level
// where parity often fails, with the post-processor correcting any kept
// event (THRESH 255). Codewords with an erased or frozen decision must leave
// uncorrected, at least one of them with failed parity, and the others must
// still be corrected. The stream comparison checks every word against the
// model.
task automatic test_ppp_erase();
  logic [31:0] events[4] = '{32'h1_01_01, 32'h1_00_01, 32'h1_05_07, 32'h1_02_07};
  foreach (events[i]) apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), events[i]);
  apb_write(global_addr(R_GLB_PPP_CFG), (1 << 16) | (3 << 8) | 255);
  ppp_flagged_failed = 0;
  ppp_flagged_kept = 0;
  ppp_corrected = 0;
  fork
    ppp_erase_monitor();
  join_none
  clear_plan();
  sb.count_bit_errors = 1'b1;
  sb.corrections_ok   = 1'b1;
  for (int t = 0; t < TRACKS_PER_LANE; t++) begin
    role[t] = RoleData;
    rate[t] = 80.0;
    codewords[t] = 16;
    euclid[t] = 1'b1;
    start_reg[t] = (t * 6151 + seed) % 65536;
    // At this noise the mark often holds more wrong decisions than its
    // tolerance, so a missed mark flywheels onto its own last bit.
    window_auto[t] = 1'b1;
  end
  start_phase();
  for (int t = 0; t < TRACKS_PER_LANE; t++) begin
    chan[t].noise = 10.0;
    for (int row = 0; row < codewords[t]; row++) sb.allow_erasure(t, row, 4'hF);
    sb.allow_unsync(t, 0, codewords[t] - 1);
    for (int row = 3; row < 16; row += 4)
    chan[t].add_asperity(real'(frame_at_bit(t, row, 20 + 8 * t)), 70.0, 120.0);
  end
  finish_phase();
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
  $display("ppp_erase: %0d flagged codewords failed, %0d flagged passed, %0d others corrected",
           ppp_flagged_failed, ppp_flagged_kept, ppp_corrected);
  check(ppp_flagged_failed > 0, "no codeword with an erased decision failed its parity");
  check(ppp_corrected > 0, "no codeword without erasures was corrected");
endtask

task automatic run_stat_test(string name, output bit found);
  int k;
  if (!$value$plusargs("stat_k=%d", k)) k = 10;
  found = 1'b1;
  fork
    stat_monitor();
  join_none
  case (name)
    "stat_learn": test_stat_learn(k);
    "stat_freeze": test_stat_freeze();
    "stat_race": test_stat_race();
    "ppp_erase": test_ppp_erase();
    "stat_empty": test_stat_empty();
    "stat_hold": test_stat_hold();
    "stat_singular": test_stat_singular();
    "stat_ctx_reset": test_stat_ctx_reset();
    "stat_isolation": test_stat_isolation();
    "stat_ber": test_stat_ber();
    "stat_lead_silence": test_stat_lead_silence();
    default: found = 1'b0;
  endcase
  stat_close();
endtask
