// Acquisition, row alignment and target adaptation tests

task automatic run_acq_test(output bit known);
  known = 1'b1;
  case (test_name)
    "flywheel_lead": test_flywheel_lead();
    "tgt_mu": test_tgt_mu();
    "pre_straddle": test_pre_straddle();
    "lock_ref": test_lock_ref();
    default: known = 1'b0;
  endcase
endtask

// The reference channel: the target for which the timing recovery chapter
// gives its gains, and a preamble of 148 half codes
localparam int RefTarget[3] = '{40, 1, -34};
localparam int RefPreAmp = 148;
localparam real RefHeadAmp = 158.0;
localparam int StatForgetting = 10;

// per-track settings on top of the plan of the other tests
bit acq_reference[NT];
bit acq_sampled_target[NT];
int acq_det_blocks[NT];
int acq_do_thresh[NT];
int acq_sync_tol[NT];
int acq_tgt_mu[NT];
bit acq_tgt_en[NT];
int acq_stat_k[NT];
int acq_min_count[NT];
real acq_noise[NT];

function automatic void acq_clear_plan();
  for (int g = 0; g < NT; g++) begin
    acq_reference[g] = 1'b0;
    acq_sampled_target[g] = 1'b0;
    acq_det_blocks[g] = -1;
    acq_do_thresh[g] = -1;
    acq_sync_tol[g] = -1;
    acq_tgt_mu[g] = -1;
    acq_tgt_en[g] = 1'b1;
    acq_stat_k[g] = StatForgetting;
    acq_min_count[g] = StatMinCount;
    acq_noise[g] = 0.0;
  end
endfunction

function automatic logic [31:0] acq_pre_cfg(int g);
  logic [31:0] value = 0;
  int blocks = (acq_det_blocks[g] >= 0) ? acq_det_blocks[g] : QualBlocks - 1;
  value[F_PRE_QUAL_EN] = 1'b1;
  value[F_PRE_LEN+:PRE_LEN_W] = PRE_LEN_W'(LoopPreamble);
  value[F_PRE_DET_BLOCKS+:PRE_DET_BLOCKS_W] = PRE_DET_BLOCKS_W'(blocks);
  value[F_PRE_ACQ_LEN+:PRE_ACQ_LEN_W] = PRE_ACQ_LEN_W'(acq_bits[g] / 4);
  value[F_PRE_AMP+:PRE_AMP_W] = PRE_AMP_W'(acq_reference[g] ? RefPreAmp : preamble_amplitude(g));
  return value;
endfunction

// One head at every rate, whose preamble reads 148 half codes at 50 Mb/s.
// The zero-gain start scales the preamble to PRE_AMP, so the equalizer is
// designed for the head amplitude times PRE_AMP over the preamble's own
// magnitude, and for RefTarget at every rate. With acq_sampled_target the
// head is replaced by a channel whose bit-rate samples are RefTarget in ADC
// codes, whose preamble reads about 148 half codes at every rate.
task automatic reference_channel(int g);
  rft_tb_eqdesign eq_design = new();
  real            pulse             [][];
  real            head = RefHeadAmp;
  if (acq_sampled_target[g]) begin
    chan[g].sampled_target = 1'b1;
    foreach (chan[g].sampled_taps[i]) begin
      chan[g].sampled_taps[i] = real'(RefTarget[i]) / real'(RefTarget[0]);
    end
    head = real'(RefTarget[0]);
  end
  // preamble_amplitude scales with the channel's amplitude, so set it first
  chan[g].amp = head;
  chan[g].amp = head * real'(RefPreAmp) / real'(preamble_amplitude(g));
  pulse = new[rft_tb_eqdesign::Phases];
  foreach (pulse[m]) begin
    real mu = (real'(m) + 0.5) / real'(rft_tb_eqdesign::Phases);
    pulse[m] = new[2 * rft_tb_eqdesign::Span + 1];
    foreach (pulse[m][j])
    pulse[m][j] = chan[g].pulse_interpolated(real'(j - rft_tb_eqdesign::Span) + phase[g], mu);
  end
  eq_design.solve_for_target(pulse, FIR_TAPS, RefTarget, 0.003 * chan[g].amp * chan[g].amp,
                             design_cursor(g));
  chan[g].amp = head;
  det_delay[g] = eq_design.delay;
  target[g] = eq_design.target;
  loops_after_design(g, eq_design);
  for (int i = 0; i < FIR_TAPS; i++)
    apb_write(track_addr(g, R_FIR_COEF_BASE + 12'(4 * i)), eq_design.coef[i] & 32'h3FF);
  apb_write(track_addr(g, R_DET_TARGET), {8'h0, 8'(target[g][2]), 8'(target[g][1]), 8'(target[g][0])
            });
  if (!euclid[g]) load_euclidean_store(g);
  configure_loops(g);
endtask

// The reference channel's isolated transitions clip at the ADC, and the
// groups that hold a saturated sample are erased
task automatic allow_clipped_rows(int g);
  for (int r = 0; r < codewords[g]; r++) sb.allow_erasure(g, r, 4'hF);
endtask

// Settings of this file, after configure_track and before the enable
task automatic acq_setup(int g);
  if (acq_reference[g]) reference_channel(g);
  if (acq_noise[g] > 0.0) chan[g].noise = acq_noise[g];
  if (loops_on[g]) apb_write(track_addr(g, R_PRE_CFG), acq_pre_cfg(g));
  if (acq_do_thresh[g] >= 0)
    apb_write(track_addr(g, R_FE_DROPOUT), {12'h0, 4'h4, 8'(dropout_count[g]), 8'(acq_do_thresh[g])
              });
  if (acq_sync_tol[g] >= 0)
    apb_write(track_addr(g, R_SYNC_CFG), {
              12'(sync_window[g]), 4'h0, 2'b0, 6'(acq_sync_tol[g]), 2'b0, 6'd32});
  if (acq_tgt_mu[g] >= 0) begin
    logic [31:0] ctrl = stat_ctrl_value(g, 1'b0);
    logic [31:0] value = 0;
    ctrl[F_CTRL_CTX_RESET] = 1'b1;
    apb_write(track_addr(g, R_TRK_CTRL), ctrl);
    value[F_STAT_CTX_EN] = 1'b1;
    value[F_STAT_TGT_EN] = acq_tgt_en[g];
    value[F_STAT_K+:4] = 4'(acq_stat_k[g]);
    value[F_STAT_TGT_MU+:4] = 4'(acq_tgt_mu[g]);
    value[F_STAT_MIN_COUNT+:6] = 6'(acq_min_count[g]);
    apb_write(track_addr(g, R_STAT_CFG), value);
  end
endtask

// start_phase with acq_setup between each track's set-up and its enable
task automatic acq_start_phase();
  longint limit;
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (enabled_now[g]) apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    enabled_now[g] = 1'b0;
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] != RoleData) continue;
    configure_track(g);
    acq_setup(g);
  end
  for (int g = 0; g < NT; g++) begin
    if (role[g] != RoleData) continue;
    enable_track(g);
    place_sector(g, FirstCell + skew_bits[g]);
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

//---------------------------------------------------------------------------
// Row alignment behind a flywheeled track
//---------------------------------------------------------------------------

// Two tracks whose data lie within 16 bits of each other. Track 1's mark has
// five wrong bits against a tolerance of one, and its sync window closes
// lead decisions before the mark's last bit, so it flywheels lead bits ahead
// of its data. Track 0 finds its mark. The real skew is below the limit of
// 64, so every row of track 0 must leave with SYNC and none late. One phase
// per lead, from +lead_first to +lead_last in steps of +lead_step, with a
// reset between phases.
task automatic test_flywheel_lead();
  rft_tb_rng pick = new(64'(seed) * 389 + 11);
  int first;
  int last;
  int step;
  if (!$value$plusargs("lead_first=%d", first)) first = 85;
  if (!$value$plusargs("lead_last=%d", last)) last = first;
  if (!$value$plusargs("lead_step=%d", step)) step = 8;
  check(NT >= 2 && step > 0, "the flywheel lead test needs two tracks and a positive step");
  if (NT < 2 || step <= 0) return;
  for (int lead = first; lead <= last; lead += step) begin
    if (lead > first) begin
      apply_reset(6);
      sb.restart_stream();
    end
    flywheel_lead_phase(lead, pick);
  end
endtask

task automatic flywheel_lead_phase(int lead, rft_tb_rng pick);
  int  ahead = 1;
  int  found = 0;
  int  offset;
  real agree;
  clear_plan();
  acq_clear_plan();
  for (int t = 0; t < 2; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 8;
    window_auto[t] = 1'b1;
    start_reg[t] = int'(pick.below(65536));
    // silence before the sectors, so that a window far short of the mark
    // is still above zero
    skew_bits[t] = 100 + int'(pick.below(17));
  end
  window_early[ahead] = lead;
  sync_errors[ahead]  = 5;
  acq_sync_tol[ahead] = 1;
  acq_start_phase();
  $display("flywheel lead %0d: data of tracks 0 and 1 at bits %0d and %0d, SYNC_CFG.WINDOW %0d",
           lead, first_cell[0], first_cell[ahead], sync_window[ahead]);
  // the scheduler may give either track a row base
  sb.rebased[0] = 1'b1;
  sb.rebased[ahead] = 1'b1;
  sb.expect_unsync(ahead, 0, codewords[ahead] - 1);
  finish_phase();

  for (int r = 0; r < codewords[0]; r++) if (sb.seen.exists(rft_tb_scoreboard::key(0, r))) found++;
  $display("flywheel lead %0d: %0d of %0d rows of track 0 sent", lead, found, codewords[0]);
  apb_read_check(count_addr(0, EVT_SYNC_FOUND), 32'h1);
  apb_read_check(count_addr(ahead, EVT_SYNC_MISS), 32'h1);
  apb_read_check(count_addr(ahead, EVT_SYNC_FOUND), 32'h0);
  for (int t = 0; t < 2; t++) apb_read_check(count_addr(t, EVT_LATE_DROP), 32'h0);

  // the flywheel must sit exactly lead bits ahead, or the scene is not the one
  agree = flywheel_offset(ahead, lead, offset);
  $display("flywheel lead %0d: track %0d rows sit %0d bits ahead (%.3f of the bits agree)", lead,
           ahead, offset, agree);
  check(agree >= 0.95 && offset == lead, $sformatf(
        "track %0d: flywheeled rows %0d bits ahead (%.3f agree), expected %0d",
        ahead,
        offset,
        agree,
        lead
        ));
endtask

//---------------------------------------------------------------------------
// Target adaptation steps
//---------------------------------------------------------------------------

// Every track with every loop and the DC loop, the statistics engine with
// contexts and target adaptation at STAT_CFG.TGT_MU = +tgt_mu (4 if not
// given), K = +stat_k (10) and MIN_COUNT = +min_count (8), a training burst
// of 1,000 bits, 3 codes rms of noise, +rate Mb/s (50) and a resync mark
// before every +resync_every-th codeword (none if not given), +resync_len
// bits long (16). +reference puts every track on the reference channel, with
// its target and PRE_AMP, where clipped groups may be erased. +sampled_target
// takes the same target and PRE_AMP on a channel whose bit-rate samples are
// the target itself, which never clips, so no group may be erased there.
// +tgt_off leaves TGT_EN low, so that only the contexts learn. Every row
// must read as written, and outside the clipping reference channel every
// resync mark must be found. No track of lane 0 (the lane that the engine
// tests watch) may have a context solved or a SINGULAR raised before its
// first training word.
task automatic test_tgt_mu();
  int  mu;
  int  k;
  int  min_count;
  int  every;
  int  mark_len;
  real bit_rate;
  bit  reference;
  bit  sampled;
  bit  tgt_off;
  if (!$value$plusargs("tgt_mu=%d", mu)) mu = 4;
  if (!$value$plusargs("stat_k=%d", k)) k = StatForgetting;
  if (!$value$plusargs("min_count=%d", min_count)) min_count = StatMinCount;
  if (!$value$plusargs("resync_every=%d", every)) every = 0;
  if (!$value$plusargs("resync_len=%d", mark_len)) mark_len = ResyncLen;
  if (!$value$plusargs("rate=%f", bit_rate)) bit_rate = 50.0;
  check(mark_len >= 1 && mark_len <= 32, $sformatf("resync mark of %0d bits", mark_len));
  if (mark_len < 1 || mark_len > 32) return;
  reference = $test$plusargs("reference");
  sampled   = $test$plusargs("sampled_target");
  tgt_off   = $test$plusargs("tgt_off");
  loop_tracks(bit_rate, 8);
  acq_clear_plan();
`ifndef RFT_TB_PORTS_ONLY
  stat_clear_counts();
  fork
    stat_monitor();
  join_none
`endif
  for (int g = 0; g < NT; g++) begin
    euclid[g] = 1'b0;
    dc_loop[g] = 1'b1;
    train_len[g] = 1000;
    resync_every[g] = every;
    resync_len[g] = mark_len;
    acq_reference[g] = reference || sampled;
    acq_sampled_target[g] = sampled;
    acq_noise[g] = 3.0;
    acq_tgt_mu[g] = mu;
    acq_tgt_en[g] = !tgt_off;
    acq_stat_k[g] = k;
    acq_min_count[g] = min_count;
  end
  acq_start_phase();
  if (reference && !sampled) for (int g = 0; g < NT; g++) allow_clipped_rows(g);
  finish_phase();
  check(sb.bit_errors == 0, $sformatf(
        "TGT_MU %0d%s: %0d bit errors", mu, tgt_off ? ", TGT_EN low" : "", sb.bit_errors));
  for (int g = 0; g < NT; g++) begin
    apb_read_check(count_addr(g, EVT_SYNC_FOUND), 32'h1);
    apb_read_check(track_addr(g, R_RESYNC_CFG), resync_cfg_word(g));
    if (!reference || sampled)
      apb_read_check(count_addr(g, EVT_RESYNC_FOUND), sector[g].resync_start.size());
  end
`ifndef RFT_TB_PORTS_ONLY
  for (int slot = 0; slot < TRACKS_PER_LANE; slot++) begin
    check(stat_first_train[slot] >= 0 && stat_early_jobs[slot] == 0, $sformatf(
          "track %0d: %0d store writes or SINGULAR events before its first training word (cycle %0d)",
          StatBase + slot,
          stat_early_jobs[slot],
          stat_first_train[slot]
          ));
  end
`endif
  $display(
      "tgt_mu %0d%s, K %0d, %.0f Mb/s%s, resync %0d bits: %0d segments, %0d bit errors, %0d erased groups",
      mu, tgt_off ? " (TGT_EN low)" : "", k, bit_rate,
      sampled ? ", sampled target" : (reference ? ", reference channel" : ""), mark_len,
      sb.segments, sb.bit_errors, sb.erased_groups);
endtask

//---------------------------------------------------------------------------
// Tone detection at the preamble start
//---------------------------------------------------------------------------

// One track on the reference channel, 16 sectors with 40 to 85 bits of
// silence before the preamble, so that the 16-interpolant blocks of the tone
// search meet the preamble start at every alignment. PRE_CFG.DET_BLOCKS is
// +det_blocks (0 if not given) and FE_DROPOUT.DO_THRESH +do_thresh (0 if
// not given, which keeps the dropout flags off). Every sector must be
// acquired and its sync mark found.
task automatic test_pre_straddle();
  real bit_rate;
  int  blocks;
  int  thresh;
  int  lost = 0;
  int  g = 0;
  if (!$value$plusargs("rate=%f", bit_rate)) bit_rate = 50.0;
  if (!$value$plusargs("det_blocks=%d", blocks)) blocks = 0;
  if (!$value$plusargs("do_thresh=%d", thresh)) thresh = 0;
  for (int k = 0; k < 16; k++) begin
    logic [31:0] found;
    logic [31:0] status;
    loop_tracks(bit_rate, 2);
    acq_clear_plan();
    for (int t = 0; t < NT; t++) if (t != g) role[t] = RoleOff;
    skew_bits[g] = 32 + 3 * k;
    acq_reference[g] = 1'b1;
    acq_det_blocks[g] = blocks;
    acq_do_thresh[g] = thresh;
    acq_noise[g] = 1.5;
    apb_write(count_addr(g, EVT_SYNC_FOUND), 32'h0);
    apb_write(count_addr(g, EVT_SYNC_MISS), 32'h0);
    acq_start_phase();
    allow_clipped_rows(g);
    finish_phase();
    apb_read(count_addr(g, EVT_SYNC_FOUND), found);
    apb_read(track_addr(g, R_TRK_STATUS), status);
    $display("pre_straddle: sector %0d after %0d bits of silence, SYNC_FOUND %0d, LOCKED %0d", k,
             first_cell[g], found, status[F_STATUS_LOCKED]);
    if (found != 1 || !status[F_STATUS_LOCKED]) lost++;
    check(found == 1 && status[F_STATUS_LOCKED], $sformatf(
          "sector %0d after %0d bits of silence: SYNC_FOUND %0d, LOCKED %0d",
          k,
          first_cell[g],
          found,
          status[F_STATUS_LOCKED]
          ));
  end
  $display("pre_straddle: %0d of 16 sectors lost at %.0f Mb/s with DET_BLOCKS %0d", lost, bit_rate,
           blocks);
endtask

//---------------------------------------------------------------------------
// Lock on the reference channel
//---------------------------------------------------------------------------

// Every track of the build at 80 Mb/s and 1% slow on the reference channel,
// with 1.5 codes rms of noise and the DC loop on. The POST step measures the
// lock bit of every track against bit 150. +speed=P sets the tape speed
// offset to P percent instead of -1. With +dc_offset=N each track reads
// a DC offset drawn within N codes either side of zero, and with
// +start_bits=N its sector starts up to N - 1 bits later than usual, so that
// the preamble meets the tone search's blocks at any bit. The start within
// a bit and against the samples is drawn by loop_tracks in any case.
// +sampled_target puts every track on the channel whose bit-rate samples
// are the target, as tgt_mu does. That channel never clips, so no group may
// be erased there.
task automatic test_lock_ref();
  rft_tb_rng pick = new(64'(seed) * 6151 + 97);
  real bit_rate;
  real dc_offset;
  int start_bits;
  real speed;
  bit sampled;
  if (!$value$plusargs("rate=%f", bit_rate)) bit_rate = 80.0;
  if (!$value$plusargs("speed=%f", speed)) speed = -1.0;
  if (!$value$plusargs("dc_offset=%f", dc_offset)) dc_offset = 0.0;
  if (!$value$plusargs("start_bits=%d", start_bits)) start_bits = 1;
  sampled = $test$plusargs("sampled_target");
  loop_tracks(bit_rate, 4);
  acq_clear_plan();
  for (int g = 0; g < NT; g++) begin
    chan[g].speed_offset = speed / 100.0;
    dc_loop[g] = 1'b1;
    acq_reference[g] = 1'b1;
    acq_sampled_target[g] = sampled;
    acq_noise[g] = 1.5;
    if (dc_offset > 0.0) chan[g].dc = dc_offset * (2.0 * pick.uniform() - 1.0);
    skew_bits[g] = int'(pick.below(start_bits));
    $display("lock_ref: track %0d, DC %.2f codes, first bit %0d, start %.3f bit", g, chan[g].dc,
             FirstCell + skew_bits[g], start_offset[g]);
  end
  loop_check("lock");
  acq_start_phase();
  if (!sampled) for (int g = 0; g < NT; g++) allow_clipped_rows(g);
  finish_phase();
  check_locked_and_synced();
endtask
