// Constrained-random test, included in rft_tb_top

localparam int RandomPhases = 3;
localparam int ImpairNone = 0;
localparam int ImpairClip = 1;
localparam int ImpairAsperity = 2;

int random_sync_found[NT];
int random_ta_seen[NT];
real random_amp[NT];

// One phase's plan. Every track of a tape runs at the same rate, with the
// same sector layout, so that the rows line up within the skew that the
// scheduler takes. Role, skew, start phase, metric, DC loop, speed offset
// and impairment are drawn per track. The loops are on or off for the whole
// run, because a phase writes the loop registers only when they are on.
//
// The phase's rate is drawn inside one of the eleven rate bins of the cover
// plan, and the bin walks with the seed: run r = seed / 2 takes bins 3r to
// 3r + 2 (mod 11), and odd seeds run the loops. Seeds 101 to 108 therefore
// visit every rate bin with and without the loops. Track 0 always uses the
// store's metric and track 1 the Euclidean one.
localparam int NumRateBins = 11;

function automatic real random_rate(rft_tb_rng pick, int rate_bin);
  int low[NumRateBins] = '{20, 21, 35, 36, 50, 51, 65, 66, 78, 79, 80};
  int high[NumRateBins] = '{20, 34, 35, 49, 50, 64, 65, 77, 78, 79, 80};
  int span_tenths = (high[rate_bin] - low[rate_bin]) * 10;
  return real'(low[rate_bin]) + real'(pick.below(span_tenths + 1)) / 10.0;
endfunction

function automatic void random_plan(rft_tb_rng pick, bit with_loops, int phase_index,
                                    output int impair[NT]);
  int  rate_bin = ((seed / 2) * RandomPhases + phase_index) % NumRateBins;
  real phase_rate = random_rate(pick, rate_bin);
  int  phase_rows = 4 + int'(pick.below(3));
  int  phase_resync = int'(pick.below(3));
  int  phase_train = pick.coin() ? 0 : 64;
  int  data_tracks = 0;
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    int draw = int'(pick.below(10));
    role[g] = (draw < 7) ? RoleData : (draw < 9) ? RoleNoise : RoleOff;
    rate[g] = phase_rate;
    codewords[g] = phase_rows;
    resync_every[g] = phase_resync;
    train_len[g] = phase_train;
    start_reg[g] = int'(pick.below(65536));
    skew_bits[g] = int'(pick.below(65));
    euclid[g] = (g == 0) ? 1'b0 : (g == 1) ? 1'b1 : pick.below(4) != 0;
    dc_loop[g] = pick.coin();
    impair[g] = ImpairNone;
    loops_on[g] = with_loops;
    // a noise track of an earlier phase has lost its signal
    chan[g].amp = random_amp[g];
    chan[g].speed_offset = 0.0;
    if (with_loops) begin
      phase[g] = 0.5;
      start_offset[g] = pick.uniform() - 0.5;
      chan[g].speed_offset = (pick.uniform() - 0.5) * 0.01;
    end else begin
      int draw_impair = int'(pick.below(5));
      phase[g] = 0.0;
      if (draw_impair == 0) impair[g] = ImpairClip;
      if (draw_impair == 1 && phase_rows >= 5) begin
        impair[g]  = ImpairAsperity;
        dc_loop[g] = 1'b1;
      end
    end
    if (role[g] == RoleData) data_tracks++;
  end
  if (data_tracks == 0) role[0] = RoleData;
endfunction

function automatic void random_backpressure(rft_tb_rng pick);
  case (pick.below(
      3
  ))
    0: ready_mode = ReadyAlways;
    1: begin
      ready_mode = ReadyRandom;
      ready_low_permille = int'(pick.below(251));
    end
    default: begin
      ready_mode = ReadyPeriodic;
      ready_period = 4 + int'(pick.below(29));
      ready_low_cycles = int'(pick.below(ready_period / 4 + 1));
    end
  endcase
endfunction

// A saturated sample in row 1, erased around the main tap, as in the clip
// test, or an asperity in row 2 whose rows may carry errors and erasures
task automatic random_impair(int g, int kind);
  int frame;
  int row, position;
  if (kind == ImpairClip) begin
    frame = frame_at_bit(g, 1, 24);
    chan[g].add_clip(frame, 127);
    bit_at_frame(g, frame, row, position);
    position += FIR_TAPS / 2 - det_delay[g];
    check(row == 1, $sformatf("clip of track %0d lands in row %0d", g, row));
    sb.expect_erasure(g, row, position, 3);
  end else if (kind == ImpairAsperity) begin
    frame = frame_at_bit(g, 2, 20);
    chan[g].add_asperity(real'(frame), 70.0, 120.0);
    sb.allow_errors(g, 2, codewords[g] - 1);
    random_ta_seen[g]++;
  end
endtask

// Phases of random tracks: rate and sector layout per phase, and per track
// the role, skew, start phase, metric, DC loop, speed offset with the loops,
// a clip or an asperity without them, and interrupt enables written in
// mid-traffic, under random backpressure
task automatic test_random();
  rft_tb_rng pick = new(64'(seed) * 64'h2545_F491_4F6C_DD1D + 64'd77);
  bit        with_loops;
  int        impair                                                   [NT];
  int        phases;
  if (!$value$plusargs("phases=%d", phases)) phases = RandomPhases;
  with_loops = seed % 2 == 1;
  clear_loop_plan();
  for (int g = 0; g < NT; g++) begin
    random_sync_found[g] = 0;
    random_ta_seen[g] = 0;
    random_amp[g] = chan[g].amp;
  end

  for (int p = 0; p < phases; p++) begin
    random_plan(pick, with_loops, p, impair);
    random_backpressure(pick);
    start_phase();
    for (int g = 0; g < NT; g++) begin
      if (role[g] == RoleData) random_impair(g, impair[g]);
    end

    // register traffic while the sectors are read
    idle(200 + int'(pick.below(1300)));
    for (int g = 0; g < NT; g++) begin
      logic [31:0] enables;
      if (role[g] == RoleOff) continue;
      enables = pick.below(65536);
      apb_write(track_addr(g, R_TRK_IRQ_ENABLE), enables);
      apb_read_check(track_addr(g, R_TRK_IRQ_ENABLE), enables, 32'h0000_FFFF);
      apb_read_check(track_addr(g, R_TRK_STATUS), 32'h1, 32'h1);
    end
    finish_phase();

    for (int g = 0; g < NT; g++) begin
      logic [31:0] count;
      if (role[g] == RoleData) random_sync_found[g]++;
      if (role[g] != RoleOff) apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h0);
      apb_read_check(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_SYNC_FOUND)), random_sync_found[g],
                     32'h0000_00FF);
      apb_read(track_addr(g, R_COUNT_BASE + 12'(4 * EVT_TA)), count);
      check(random_ta_seen[g] == 0 || count != 0, $sformatf(
            "track %0d: no thermal asperity counted after %0d asperities", g, random_ta_seen[g]));
    end
  end
  ready_mode = ReadyAlways;
  check(sb.stray_bit_errors == 0, $sformatf(
        "%0d bit errors outside the impaired rows", sb.stray_bit_errors));
endtask

// every track's plan of a phase, for the cover points
function automatic void cover_phase();
  for (int g = 0; g < NT; g++)
  u_cov.sample_track(role[g], rate[g], chan[g].speed_offset, skew_bits[g], ready_mode, loops_on[g],
                     euclid[g]);
endfunction
