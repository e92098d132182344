// Tests of review findings: the tone search window, lanes that are not built,
// register writes that meet their event, and new sectors behind a queued one

task automatic run_review_test(output bit known);
  known = 1'b1;
  case (test_name)
    "tone_search": test_tone_search();
    "lane_range": test_lane_range();
    "reg_race": test_reg_race();
    "deskew_epoch": test_deskew_epoch();
    "deskew_third": test_deskew_third();
    default: known = 1'b0;
  endcase
endtask

// irq edges, by the cycle in which irq first shows the new level
longint irq_rises[$];
longint irq_falls[$];
logic irq_before = 1'b0;

always @(posedge clk) begin
  if (rst_n && !in_reset) begin
    if (irq && !irq_before) irq_rises.push_back(cycle);
    if (!irq && irq_before) irq_falls.push_back(cycle);
  end
  irq_before <= irq;
end

function automatic int edges_between(longint seen[$], longint first, longint last);
  int count = 0;
  foreach (seen[i]) if (seen[i] >= first && seen[i] <= last) count++;
  return count;
endfunction

// An access whose setup phase falls in a given cycle, which must not have
// passed yet
task automatic access_at(input longint setup, input logic [17:0] addr, input bit write,
                         input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
  wait_until(setup - 1);
  apb.access(addr, write, wdata, rdata, error);
  check(apb.setup_cycle == setup, $sformatf(
        "access to %05h set up in cycle %0d, planned for %0d", addr, apb.setup_cycle, setup));
endtask

// SAT of a forced sample: the sample of a slot's frame is at the port in
// cycle 4 * frame + slot, and the front end raises the event as the word
// leaves, 5 + d cycles later
function automatic longint sat_cycle(int g, int frame);
  longint port = longint'(frame) * FRAME_LEN + g % TRACKS_PER_LANE;
  return port + 5 + front_end_delay(port);
endfunction

function automatic longint force_sat(int g, int frames_ahead);
  int frame = current_frame() + frames_ahead;
  chan[g].add_clip(frame, 127);
  return sat_cycle(g, frame);
endfunction

//---------------------------------------------------------------------------
// Tone search window
//---------------------------------------------------------------------------

localparam int ToneWindow = 4;
// A bit period of 1.5 samples puts the 16 * ToneWindow interpolants of a
// window on exactly 24 * ToneWindow samples, so every window has the same
// length in cycles whatever its first strobe
localparam logic [31:0] ToneFreePeriod = 32'h0030_0000;
localparam int WindowCycles = FRAME_LEN * 24 * ToneWindow;

function automatic logic [31:0] tone_free_pre_cfg();
  logic [31:0] value = 0;
  value[F_PRE_QUAL_EN] = 1'b1;
  value[F_PRE_LEN+:PRE_LEN_W] = PRE_LEN_W'(64);
  value[F_PRE_DET_BLOCKS+:PRE_DET_BLOCKS_W] = PRE_DET_BLOCKS_W'(1);
  value[F_PRE_ACQ_LEN+:PRE_ACQ_LEN_W] = PRE_ACQ_LEN_W'(8);
  // far above the noise's block magnitude, so no block of noise qualifies
  value[F_PRE_AMP+:PRE_AMP_W] = PRE_AMP_W'(200);
  return value;
endfunction

function automatic logic [31:0] noise_ctrl(bit enable, bit arm);
  logic [31:0] ctrl = 0;
  ctrl[F_CTRL_ENABLE] = enable;
  ctrl[F_CTRL_EUCLID] = 1'b1;
  ctrl[F_CTRL_SECTOR_ARM] = arm;
  return ctrl;
endfunction

// Clears every SYNC_MISS that raises irq until a cycle, and returns the
// cycles in which irq rose
task automatic serve_tone_misses(int g, longint last_cycle, ref longint rises[$]);
  int served = irq_rises.size();
  while (cycle < last_cycle) begin
    @(posedge clk);
    if (irq_rises.size() > served) begin
      rises.push_back(irq_rises[served]);
      served = irq_rises.size();
      apb_read_check(track_addr(g, R_TRK_STATUS), (1 << F_STATUS_TONE_MISS) | 1,
                     (1 << F_STATUS_TONE_MISS) | 32'h1F);
      apb_write(track_addr(g, R_TRK_IRQ_STATUS), 1 << EVT_SYNC_MISS);
    end
  end
endtask

// Every closure after the first of one arming lies exactly one window after
// the one before
function automatic void check_window_spacing(longint rises[$], string what);
  for (int i = 1; i < rises.size(); i++)
  check(rises[i] - rises[i-1] == WindowCycles, $sformatf(
        "%s: SYNC_MISS %0d raised irq %0d cycles after the one before, a window is %0d",
        what,
        i,
        rises[i] - rises[i-1],
        WindowCycles
        ));
endfunction

// The window closes with the 16 * WINDOW-th interpolant of the search,
// counted from the arming visit. The qualifier sends the miss four cycles
// after that interpolant is at its input, framing raises SYNC_MISS in the
// track's next slot, and irq follows three cycles later. The interpolant's
// own cycle depends on the strobes, so the first close is held to a span
// that holds every strobe phase: after a rising ENABLE it is counted from
// the run's first front-end word, whose first interpolant comes two to five
// frames later, and after a SECTOR_ARM from cycle S + 2.
function automatic void check_first_closure(longint rises[$], longint armed, int earliest,
                                            int latest, string what);
  check(rises.size() > 0, $sformatf("%s: no SYNC_MISS", what));
  if (rises.size() == 0) return;
  $display("tone search %s: %0d closes, the first raised irq %0d cycles after the arming", what,
           rises.size(), rises[0] - armed);
  check(rises[0] >= armed + earliest && rises[0] <= armed + latest, $sformatf(
        "%s: first SYNC_MISS raised irq %0d cycles after the arming, expected %0d to %0d",
        what,
        rises[0] - armed,
        earliest,
        latest
        ));
endfunction

// Track 3 is armed with the qualifier on and carries only noise, while its
// lane-mates read a sector without the qualifier. Its window closes every
// 16 * WINDOW interpolants with one SYNC_MISS, it sends nothing, and the
// rows leave without it. A SECTOR_ARM and a rising ENABLE open a new
// window and clear TONE_MISS, and a track disabled inside its window raises
// nothing.
task automatic test_tone_search();
  int quiet = 3;
  longint rises[$];
  longint armed;
  int misses;
  check(NT >= 4, "the tone search test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = (t == quiet) ? RoleNoise : RoleData;
    rate[t] = 50.0;
    codewords[t] = 6;
    start_reg[t] = (t == quiet) ? 0 : (t * 4099) % 65536;
    // without QUAL_EN the window never opens
    apb_write(track_addr(t, R_PRE_SEARCH), ToneWindow);
  end
  apb_write(track_addr(quiet, R_TRK_BIT_PERIOD), ToneFreePeriod);
  apb_write(track_addr(quiet, R_PRE_CFG), tone_free_pre_cfg());
  apb_write(track_addr(quiet, R_FE_DROPOUT), {12'h0, 4'h4, 8'hFF, 8'h08});
  apb_write(track_addr(quiet, R_TRK_IRQ_ENABLE), 1 << EVT_SYNC_MISS);
  apb_read_check(track_addr(quiet, R_PRE_SEARCH), ToneWindow);

  // windows close while the lane-mates read their sector
  start_phase();
  armed = run_fe_cycle[quiet];
  serve_tone_misses(quiet, deadline, rises);
  check(sb.complete(), $sformatf("output incomplete at cycle %0d", cycle));
  sb.finish_phase();
  check(sb.timeouts == 0, $sformatf("%0d segments timed out beside the silent track", sb.timeouts));
  check(rises.size() >= 8, $sformatf("only %0d windows closed during the sector", rises.size()));
  check_first_closure(rises, armed, WindowCycles + 8, WindowCycles + 40, "after ENABLE");
  check_window_spacing(rises, "after ENABLE");

  // the counter between two closures, and the lane-mates
  wait_until(rises[$] + WindowCycles / 2);
  misses = rises.size();
  apb_read_check(count_addr(quiet, EVT_SYNC_MISS), misses);
  apb_read_check(count_addr(quiet, EVT_SYNC_FOUND), 32'h0);
  for (int t = 0; t < NT; t++) begin
    if (t == quiet) continue;
    apb_read_check(count_addr(t, EVT_SYNC_MISS), 32'h0);
    apb_read_check(count_addr(t, EVT_SYNC_FOUND), 32'h1);
    apb_read_check(track_addr(t, R_TRK_STATUS), 32'h0, 1 << F_STATUS_TONE_MISS);
  end

  // SECTOR_ARM in mid-window restarts the window and clears TONE_MISS
  wait_until(rises[$] + WindowCycles / 2);
  apb_write(track_addr(quiet, R_TRK_CTRL), noise_ctrl(1'b1, 1'b1));
  armed = write_effect_cycle();
  // the arming visit comes within a frame, and the qualifier's state four
  // cycles after it
  idle(12);
  apb_read_check(track_addr(quiet, R_TRK_STATUS), 32'h1, (1 << F_STATUS_TONE_MISS) | 32'h1);
  rises.delete();
  serve_tone_misses(quiet, armed + 3 * WindowCycles + WindowCycles / 2, rises);
  check(rises.size() == 3, $sformatf("%0d SYNC_MISS in three windows after SECTOR_ARM", rises.size()
        ));
  check_first_closure(rises, armed, WindowCycles - 4, WindowCycles + 24, "after SECTOR_ARM");
  check_window_spacing(rises, "after SECTOR_ARM");
  misses += rises.size();
  apb_read_check(count_addr(quiet, EVT_SYNC_MISS), misses);

  // TONE_MISS is kept while the track is off, and a rising ENABLE clears
  // it. Then the track is disabled inside the window that ENABLE opened.
  wait_until(rises[$] + WindowCycles / 2);
  apb_write(track_addr(quiet, R_TRK_CTRL), noise_ctrl(1'b0, 1'b0));
  idle(20);
  apb_read_check(track_addr(quiet, R_TRK_STATUS), 1 << F_STATUS_TONE_MISS,
                 (1 << F_STATUS_TONE_MISS) | 32'h1F);
  apb_write(track_addr(quiet, R_TRK_CTRL), noise_ctrl(1'b1, 1'b0));
  armed = write_effect_cycle();
  idle(12);
  apb_read_check(track_addr(quiet, R_TRK_STATUS), 32'h1, (1 << F_STATUS_TONE_MISS) | 32'h1);
  wait_until(armed + WindowCycles / 2);
  apb_write(track_addr(quiet, R_TRK_CTRL), noise_ctrl(1'b0, 1'b0));
  enabled_now[quiet] = 1'b0;
  idle(3 * WindowCycles);
  check(edges_between(irq_rises, armed, cycle) == 0, "irq rose for a track disabled in its window");
  apb_read_check(count_addr(quiet, EVT_SYNC_MISS), misses);
  apb_read_check(track_addr(quiet, R_TRK_IRQ_STATUS), 32'h0, 1 << EVT_SYNC_MISS);
  check(!irq, "irq high after the silent track was disabled");
endtask

//---------------------------------------------------------------------------
// Lanes that are not built
//---------------------------------------------------------------------------

// Every register of lane 0 and of the global block that a stray access
// could change, read back in a fixed order
task automatic lane_snapshot(ref logic [31:0] values[$]);
  logic [11:0] offsets[] = '{
      R_TRK_CTRL,
      R_TRK_BIT_PERIOD,
      R_TRK_START_PHASE,
      R_TRK_STATUS,
      R_TRK_IRQ_STATUS,
      R_TRK_IRQ_ENABLE,
      R_FE_DC,
      R_FE_ASYM,
      R_FE_TA,
      R_FE_DROPOUT,
      R_AGC_CFG,
      R_AGC_LOOP,
      R_ITR_LOOP,
      R_ITR_SLIP,
      R_EQ_CFG,
      R_DET_CFG,
      R_DET_TARGET,
      R_STAT_CFG,
      R_SYNC_PATTERN,
      R_SYNC_CFG,
      R_RESYNC_PATTERN,
      R_RESYNC_CFG,
      R_SECTOR_CFG,
      R_SECTOR_CFG2,
      R_PRE_CFG,
      R_WR_CFG,
      R_WR_PERIOD,
      R_TRK_LOOP_FREQ,
      R_TRK_LOOP_GAIN,
      R_PRE_SEARCH,
      R_DET_STAGE_P1,
      R_DET_STAGE_P2,
      R_DET_STAGE_ADD,
      R_DET_STAGE_WEIGHT,
      R_DET_STAGE_TB0,
      R_DET_STAGE_TB1
  };
  logic [31:0] value;
  values.delete();
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    foreach (offsets[i]) begin
      apb_read(track_addr(g, offsets[i]), value);
      values.push_back(value);
    end
    for (int e = 0; e < EVT_W; e++) begin
      apb_read(count_addr(g, e), value);
      values.push_back(value);
    end
    for (int i = 0; i < FIR_TAPS; i++) begin
      apb_read(track_addr(g, R_FIR_COEF_BASE + 12'(4 * i)), value);
      values.push_back(value);
    end
    for (int i = 0; i < 4 * NUM_CTX; i++) begin
      apb_read(track_addr(g, R_DET_CTX_BASE + 12'(4 * i)), value);
      values.push_back(value);
    end
    for (int b = 0; b < NUM_BRANCH; b++) begin
      apb_read(track_addr(g, R_DET_TB_BASE + 12'(4 * b)), value);
      values.push_back(value);
    end
  end
  for (int i = 0; i < 7; i++) begin
    logic [11:0] glb[7] = '{
        R_GLB_OUT_CFG,
        R_GLB_IRQ_SUMMARY,
        R_GLB_IRQ_STATUS,
        R_GLB_IRQ_ENABLE,
        R_GLB_OVERFLOW_COUNT,
        R_GLB_PPP_CFG,
        R_GLB_CONFIG
    };
    apb_read(global_addr(glb[i]), value);
    values.push_back(value);
  end
  for (int i = 0; i < NUM_PPP_EVENTS; i++) begin
    apb_read(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), value);
    values.push_back(value);
  end
endtask

// One access to a block that is not built: refused in cycle S + 2, with
// zero read data
task automatic refused_probe(logic [17:0] addr, bit write, logic [31:0] wdata);
  logic [31:0] rdata;
  bit          error;
  apb.access(addr, write, wdata, rdata, error);
  check(error, $sformatf(
        "%s of %05h in a block that is not built not refused", write ? "write" : "read", addr));
  check(apb.last_wait == 2, $sformatf(
        "%s of %05h: pready in cycle S + %0d, expected S + 2",
        write ? "write" : "read",
        addr,
        apb.last_wait
        ));
  if (!write)
    check(rdata == 32'h0, $sformatf("refused read of %05h returned %08h, expected zero", addr, rdata
          ));
endtask

// A one-lane build refuses blocks 1 to 7 like blocks 10 to 15. Lane 0 holds
// non-reset values, a set status bit and a count before the probes, and
// every register of it and of the global block must read the same after.
task automatic test_lane_range();
  rft_tb_rng pick = new(64'(seed) * 613 + 7);
  logic [31:0] earlier[$];
  logic [31:0] later[$];
  logic [31:0] rdata;
  bit error;
  int differing = 0;
  logic [11:0] targets[] = '{
      R_TRK_CTRL,
      R_TRK_BIT_PERIOD,
      R_TRK_START_PHASE,
      R_TRK_STATUS,
      R_TRK_IRQ_STATUS,
      R_TRK_IRQ_ENABLE,
      R_FE_DC,
      R_AGC_CFG,
      R_DET_TARGET,
      R_SYNC_CFG,
      R_PRE_CFG,
      R_PRE_SEARCH,
      R_COUNT_BASE,
      R_FIR_COEF_BASE,
      R_DET_STAGE_P1,
      R_DET_COMMIT,
      R_DET_CTX_BASE,
      R_GLB_PPP_CFG,
      R_GLB_PPP_EVENT_BASE
  };
  check(NUM_LANES == 1, "the lane range test runs on a one-lane build");
  if (NUM_LANES != 1) return;

  // accepted accesses keep their stated cycles
  apb.access(global_addr(R_GLB_ID), 1'b0, 32'h0, rdata, error);
  check(!error && rdata == RDC_ID_VALUE && apb.last_wait == 2, $sformatf(
        "GLB_ID read: %08h, error %0d, pready in S + %0d", rdata, error, apb.last_wait));
  apb.access(track_addr(0, R_TRK_START_PHASE), 1'b0, 32'h0, rdata, error);
  check(!error && apb.last_wait == 3, $sformatf(
        "TRK_START_PHASE read: error %0d, pready in S + %0d", error, apb.last_wait));

  // lane 0 away from its reset values
  for (int g = 0; g < TRACKS_PER_LANE; g++) begin
    apb_write(track_addr(g, R_TRK_START_PHASE), pick.below(65536));
    apb_write(track_addr(g, R_TRK_IRQ_ENABLE), pick.below(65536) & ~32'h1);
    apb_write(track_addr(g, R_FE_DC), 32'h6A00 | pick.below(256));
    apb_write(track_addr(g, R_AGC_CFG), 32'h0080_0100 ^ (pick.below(256) << 16));
    apb_write(track_addr(g, R_DET_TARGET), 32'h0010_2028 ^ pick.below(256));
    apb_write(track_addr(g, R_SYNC_PATTERN), 32'(pick.next64()));
    apb_write(track_addr(g, R_SECTOR_CFG), pick.below(4096));
    apb_write(track_addr(g, R_PRE_SEARCH), 1 + pick.below(4095));
    apb_write(track_addr(g, R_FIR_COEF_BASE), pick.below(1024));
    apb_write(track_addr(g, R_DET_STAGE_P1), pick.below(256));
    apb_write(track_addr(g, R_DET_STAGE_ADD), pick.below(256));
    apb_write(track_addr(g, R_DET_COMMIT), g);
  end
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h40 ^ pick.below(256));
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'h4), pick.below(1 << 17));

  // a SAT count and status bit on track 0, and irq from its enable
  apb_write(track_addr(0, R_TRK_IRQ_ENABLE), 32'h1);
  apb_write(track_addr(0, R_TRK_CTRL), 32'h1);
  idle(40);
  void'(force_sat(0, 4));
  idle(60);
  apb_write(track_addr(0, R_TRK_CTRL), 32'h2);
  idle(20);
  check(irq, "irq low with track 0's SAT status enabled");
  apb_read_check(count_addr(0, EVT_SAT), 32'h1);
  lane_snapshot(earlier);

  // every block that is not built, with the registers a decode that drops
  // the block's upper bits would reach, and a random offset. Block 9 holds
  // the servo registers.
  for (int block = 1; block < 16; block++) begin
    if (block == BLOCK_GLOBAL || block == BLOCK_SERVO) continue;
    foreach (targets[i]) begin
      logic [ 1:0] slot = 2'(pick.below(4));
      logic [11:0] offset = targets[i];
      logic [31:0] data = 32'(pick.next64());
      if (offset == R_TRK_CTRL) data = 32'h0000_0701;
      if (offset == R_TRK_IRQ_STATUS) data = 32'hFFFF;
      if (offset == R_DET_COMMIT) data = pick.below(NUM_CTX);
      refused_probe({4'(block), slot, offset}, 1'b0, 32'h0);
      refused_probe({4'(block), slot, offset}, 1'b1, data);
    end
    begin
      logic [17:0] addr = {4'(block), 2'(pick.below(4)), 12'(pick.below(1024) * 4)};
      refused_probe(addr, 1'b0, 32'h0);
      refused_probe(addr, 1'b1, 32'(pick.next64()));
    end
  end
  idle(20);

  lane_snapshot(later);
  check(earlier.size() == later.size(), "the two snapshots differ in length");
  foreach (earlier[i]) begin
    if (i < later.size() && earlier[i] !== later[i]) begin
      differing++;
      if (differing <= 10)
        fail($sformatf(
             "register %0d of the snapshot: %08h before the probes, %08h after",
             i,
             earlier[i],
             later[i]
             ));
    end
  end
  checks += earlier.size();
  check(irq, "irq low after the probes, although track 0's status bit was set");
  apb_read_check(track_addr(0, R_TRK_IRQ_STATUS), 32'h1, 32'h1);
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h1);
endtask

//---------------------------------------------------------------------------
// Register writes that meet their event
//---------------------------------------------------------------------------

// The counter turn of a track from the ports: a COUNT read is answered in
// the track's next turn and pready follows three cycles later
task automatic count_turn_phase(int g, output int turn_phase);
  logic [31:0] rdata;
  bit          error;
  turn_phase = -1;
  for (int i = 0; i < 4; i++) begin
    longint setup = cycle + 2 + i;
    longint turn;
    access_at(setup, count_addr(g, EVT_SAT), 1'b0, 32'h0, rdata, error);
    turn = setup + apb.last_wait - 3;
    check(!error && turn >= setup + 1 && turn <= setup + 4, $sformatf(
          "COUNT read set up in cycle %0d: pready in S + %0d", setup, apb.last_wait));
    if (turn_phase < 0) turn_phase = int'(turn % FRAME_LEN);
    check(int'(turn % FRAME_LEN) == turn_phase, $sformatf(
          "COUNT reads answered in turns of different phases (%0d and %0d)",
          turn_phase,
          turn % FRAME_LEN
          ));
  end
endtask

// Expected COUNT after a clear whose setup phase is in cycle setup, with one
// event raised in cycle e: the clear acts in the first turn c >= setup + 1.
// An event reaches the counter within four cycles, so one raised in c - 3
// to c is still waiting or arrives in that turn and counts after the clear,
// and one raised in c - 5 or earlier was counted before it. One raised in
// c - 4 may do either, and -1 stands for that.
function automatic int count_after_clear(longint setup, longint e, int turn_phase);
  longint turn = setup + 1;
  while (int'(turn % FRAME_LEN) != turn_phase) turn++;
  if (e >= turn - 3) return 1;
  if (e <= turn - 5) return 0;
  return -1;
endfunction

task automatic saturate_sat(int g);
  chan[g].dc = 1000.0;
  idle(FRAME_LEN * ((1 << TRK_CNT_W) + 16));
  chan[g].dc = 0.0;
  idle(FRAME_LEN * 24);
  apb_read_check(count_addr(g, EVT_SAT), (1 << TRK_CNT_W) - 1);
endtask

// Track 1 is enabled on quiet media, and forced samples of +127 raise SAT in
// cycles that the front end chapter gives. A W1C of the SAT status bit and
// a COUNT write are aimed at cycles around the event's own.
task automatic test_reg_race();
  int            g = 1;
  int            turn_phase;
  int            saturated_offsets[5] = '{-8, -4, -1, 2, 5};
  longint        e;
  logic   [31:0] rdata;
  bit            error;
  check(NT >= 2, "the race test needs two tracks");
  if (NT < 2) return;
  clear_plan();
  apb_write(track_addr(g, R_FE_DROPOUT), {12'h0, 4'h4, 8'hFF, 8'h08});
  apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 1 << EVT_SAT);
  apb_write(track_addr(g, R_TRK_CTRL), 32'h1);
  enabled_now[g] = 1'b1;
  idle(40);

  // irq from cycle e + 3 on, which ties the event's cycle to the ports
  e = force_sat(g, 10);
  wait_until(e + 12);
  check(edges_between(irq_rises, e, e + 12) == 1 && irq_rises[$] == e + 3, $sformatf(
        "SAT forced for cycle %0d: irq rose in cycle %0d",
        e,
        (irq_rises.size() > 0) ? irq_rises[$] : -1
        ));

  // W1C whose apply edge (the end of S + 1) lies from three cycles before
  // the event's cycle to three after it. The bit ends set when S + 1 <= e,
  // and irq never drops when S + 1 == e.
  for (int offset = -3; offset <= 3; offset++) begin
    longint setup;
    bit     kept;
    int     falls;
    if (!irq) begin
      e = force_sat(g, 8);
      wait_until(e + 8);
    end
    check(irq, "irq low before the W1C race");
    e = force_sat(g, 12);
    setup = e - 1 + offset;
    access_at(setup, track_addr(g, R_TRK_IRQ_STATUS), 1'b1, 1 << EVT_SAT, rdata, error);
    check(!error, "W1C of TRK_IRQ_STATUS refused");
    wait_until(e + 16);
    falls = edges_between(irq_falls, setup, e + 12);
    kept  = setup + 1 <= e;
    apb_read_check(track_addr(g, R_TRK_IRQ_STATUS), kept ? 32'h1 : 32'h0, 32'h1);
    check(irq == kept, $sformatf(
          "W1C applied %0d cycles from SAT: irq %0d, expected %0d", offset, irq, kept));
    if (offset == 0) check(falls == 0, "irq dropped for a W1C that met its event, which wins");
    $display("race: W1C applied at S + 1 = e %s %0d, status %0d, irq drops %0d",
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, kept, falls);
    if (offset < 0)
      check(
          falls == 1, $sformatf(
          "W1C applied %0d cycles before SAT: irq fell %0d times, expected one drop", -offset, falls
          ));
  end
  apb_write(track_addr(g, R_TRK_IRQ_STATUS), 1 << EVT_SAT);

  // COUNT write against the counter turn. The counter holds at least one
  // event before each race, so a lost clear reads more than 1. A track's
  // events leave the front end in its own slot, which is also the phase of
  // its turns, so the sweep meets the turn of the event (c = e), the turn
  // after it and the turns before it.
  count_turn_phase(g, turn_phase);
  for (int offset = -9; offset <= 7; offset++) begin
    longint        setup;
    int            expected;
    logic   [31:0] value;
    e = force_sat(g, 4);
    wait_until(e + 8);
    e = force_sat(g, 12);
    setup = e + offset;
    expected = count_after_clear(setup, e, turn_phase);
    access_at(setup, count_addr(g, EVT_SAT), 1'b1, 32'h0, rdata, error);
    check(!error, "COUNT write refused");
    wait_until(e + 12);
    apb_read(count_addr(g, EVT_SAT), value);
    $display("race: COUNT set up in e %s %0d, expected %0d, read %0d", offset < 0 ? "-" : "+",
             offset < 0 ? -offset : offset, expected, value);
    check(expected < 0 ? value <= 1 : value == expected, $sformatf(
          "COUNT cleared in setup cycle %0d, SAT in cycle %0d: %0d, expected %s",
          setup,
          e,
          value,
          expected < 0 ? "0 or 1" : $sformatf(
              "%0d", expected
          )
          ));
  end

  // the same from a saturated counter, where a lost clear reads 0xFF
  foreach (saturated_offsets[i]) begin
    int            offset = saturated_offsets[i];
    longint        setup;
    int            expected;
    logic   [31:0] value;
    saturate_sat(g);
    e = force_sat(g, 12);
    setup = e + offset;
    expected = count_after_clear(setup, e, turn_phase);
    access_at(setup, count_addr(g, EVT_SAT), 1'b1, 32'h0, rdata, error);
    wait_until(e + 12);
    apb_read(count_addr(g, EVT_SAT), value);
    $display("race: saturated COUNT set up in e %s %0d, expected %0d, read %0d",
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, expected, value);
    check(expected < 0 ? value <= 1 : value == expected, $sformatf(
          "saturated COUNT cleared in setup cycle %0d, SAT in cycle %0d: %0d, expected %s",
          setup,
          e,
          value,
          expected < 0 ? "0 or 1" : $sformatf(
              "%0d", expected
          )
          ));
  end
  apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
  enabled_now[g] = 1'b0;
  apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h0);
  apb_write(track_addr(g, R_TRK_IRQ_STATUS), 32'hFFFF);
  race_window_miss(2);
endtask

// The same races against the SYNC_MISS of a tone search window, which
// framing raises in a later stage than the front end's SAT, so it meets the
// counter turn in another phase. The silent track's windows close exactly
// WindowCycles apart, so the first close gives the cycle of every later one.
task automatic race_window_miss(int g);
  int            turn_phase;
  longint        first;
  longint        e;
  int            close_index = 1;
  logic   [31:0] rdata;
  bit            error;
  apb_write(track_addr(g, R_TRK_BIT_PERIOD), ToneFreePeriod);
  apb_write(track_addr(g, R_PRE_CFG), tone_free_pre_cfg());
  apb_write(track_addr(g, R_PRE_SEARCH), ToneWindow);
  apb_write(track_addr(g, R_FE_DROPOUT), {12'h0, 4'h4, 8'hFF, 8'h08});
  apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 1 << EVT_SYNC_MISS);
  apb_write(track_addr(g, R_TRK_CTRL), noise_ctrl(1'b1, 1'b0));
  enabled_now[g] = 1'b1;
  first = cycle;
  while (irq_rises.size() == 0 || irq_rises[$] < first) begin
    @(posedge clk);
    check(cycle < first + 3 * WindowCycles, "no SYNC_MISS of the silent track");
    if (cycle >= first + 3 * WindowCycles) return;
  end
  first = irq_rises[$] - 3;
  count_turn_phase(g, turn_phase);
  $display("race: window SYNC_MISS in cycle %0d, phase %0d of the frame, counter turn phase %0d",
           first, first % FRAME_LEN, turn_phase);

  for (int offset = -2; offset <= 2; offset++) begin
    longint setup;
    bit     kept;
    int     falls;
    e = first + close_index * WindowCycles;
    close_index++;
    check(irq, "irq low before the W1C race with SYNC_MISS");
    setup = e - 1 + offset;
    access_at(setup, track_addr(g, R_TRK_IRQ_STATUS), 1'b1, 1 << EVT_SYNC_MISS, rdata, error);
    wait_until(e + 16);
    falls = edges_between(irq_falls, setup, e + 12);
    kept  = setup + 1 <= e;
    $display("race: W1C of SYNC_MISS applied at S + 1 = e %s %0d, status %0d, irq drops %0d",
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, kept, falls);
    apb_read_check(track_addr(g, R_TRK_IRQ_STATUS), kept ? 1 << EVT_SYNC_MISS : 0,
                   1 << EVT_SYNC_MISS);
    check(irq == kept, $sformatf("W1C applied %0d cycles from SYNC_MISS: irq %0d", offset, irq));
    if (offset == 0) check(falls == 0, "irq dropped for a W1C that met SYNC_MISS");
    // the next close sets the bit again before the next race
    if (!kept) begin
      e = first + close_index * WindowCycles;
      close_index++;
      wait_until(e + 8);
    end
  end

  for (int offset = -9; offset <= 7; offset++) begin
    longint        setup;
    int            expected;
    logic   [31:0] value;
    e = first + close_index * WindowCycles;
    close_index++;
    setup = e + offset;
    expected = count_after_clear(setup, e, turn_phase);
    access_at(setup, count_addr(g, EVT_SYNC_MISS), 1'b1, 32'h0, rdata, error);
    wait_until(e + 12);
    apb_read(count_addr(g, EVT_SYNC_MISS), value);
    $display("race: COUNT of SYNC_MISS set up in e %s %0d, expected %0d, read %0d",
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, expected, value);
    check(expected < 0 ? value <= 1 : value == expected, $sformatf(
          "COUNT cleared in setup cycle %0d, SYNC_MISS in cycle %0d: %0d, expected %0d",
          setup,
          e,
          value,
          expected
          ));
  end
  apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
  enabled_now[g] = 1'b0;
endtask

//---------------------------------------------------------------------------
// New sectors behind a queued one
//---------------------------------------------------------------------------

localparam int MaxSectors = 3;

int later_start[NT][MaxSectors];
rft_tb_sector later_sector[NT][MaxSectors];

// Sectors back to back on one track's media, each but the last with a 16-bit
// postamble. The scoreboard takes each sector's rows after the previous one's.
task automatic place_sectors(int g, int count);
  rft_tb_rng              payload = new(64'(seed) * 31 + 64'(g) * 1009 + 64'(sectors_done[g]));
  real                    strobe0 = real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0;
  longint unsigned        media_seed = 64'(seed) * 7 + 64'(g) * 104729 + 64'(sectors_done[g]);
  bit              [63:0] words                                                                [$];
  int                     offset = 0;
  first_cell[g] = FirstCell + skew_bits[g];
  for (int k = 0; k < count; k++) begin
    later_sector[g][k] = new();
    later_sector[g][k].codewords = codewords[g];
    later_sector[g][k].preamble_len = preamble_length(g);
    if (k < count - 1) later_sector[g][k].postamble_len = 16;
    later_sector[g][k].build(payload);
    later_start[g][k] = offset;
    offset += later_sector[g][k].bits.size();
  end
  sector[g] = later_sector[g][0];
  chan[g].start_grid(run_frame[g], strobe0 + (real'(first_cell[g]) - phase[g]) * chan[g].bit_period,
                     media_seed);
  for (int k = 0; k < count; k++) begin
    foreach (later_sector[g][k].bits[i]) chan[g].push_bit(later_sector[g][k].bits[i]);
    foreach (later_sector[g][k].words[i]) words.push_back(later_sector[g][k].words[i]);
    write_written(g, sectors_done[g] + k, later_sector[g][k]);
  end
  sb.expect_sector(g, words);
  sb.sector_rows[g] = codewords[g];
  sectors_done[g] += count;
endtask

// cycle by which a track has decided a bit of one of its sectors' codewords
function automatic longint sector_cycle(int g, int index, int row, int position);
  return decision_cycle(
      g, first_cell[g] + later_start[g][index] + later_sector[g][index].position(row, position));
endfunction

// One phase: the tracks flagged twice read a number of short sectors, each
// armed 24 bits after the previous one's last codeword, and the others one
// longer sector. TREADY is high one cycle in forty until every last sector's
// row 0 has been decided and probe_delay cycles have passed, so the first
// sector's rows are still queued when it arrives. A track counts as queued
// when its first sector's last row has not left by then. Every row of every
// sector must then leave, none as TIMEOUT or late.
task automatic deskew_phase(bit twice[NT], int sectors, int rows_twice, int rows_once,
                            int enable_delay, int probe_delay, output int queued);
  longint arm_at           [NT] [MaxSectors];
  longint release_at = 0;
  int     armed            [NT];
  int     pending;
  int     timeouts_before;
  int     overflows_before;
  longint limit;
  longint probe;
  clear_plan();
  queued = 0;
  timeouts_before = sb.timeouts;
  overflows_before = sb.overflow_rows;
  for (int t = 0; t < NT; t++) begin
    apb_write(count_addr(t, EVT_SYNC_FOUND), 32'h0);
    apb_write(count_addr(t, EVT_LATE_DROP), 32'h0);
    apb_write(count_addr(t, EVT_OVERFLOW), 32'h0);
  end
  apb_write(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  for (int t = 0; t < NT; t++) begin
    role[t] = twice[t] ? RoleOff : RoleData;
    rate[t] = 80.0;
    codewords[t] = twice[t] ? rows_twice : rows_once;
    start_reg[t] = (t * 2741 + rows_once * 97) % 65536;
    armed[t] = 1;
  end
  for (int t = 0; t < NT; t++) if (twice[t]) configure_track(t);
  ready_mode = ReadyPeriodic;
  ready_period = 40;
  ready_low_cycles = 39;
  start_phase();
  wait_until(cycle + enable_delay);
  for (int t = 0; t < NT; t++) begin
    if (!twice[t]) continue;
    role[t] = RoleData;
    enable_track(t);
    place_sectors(t, sectors);
    if (enable_delay > 0) sb.rebased[t] = 1'b1;
  end
  limit = cycle + 400;
  for (int t = 0; t < NT; t++) begin
    if (!twice[t]) continue;
    while (!run_seen[t] && cycle < limit) @(posedge clk);
    check(run_seen[t], $sformatf("track %0d sends no front-end word after it was enabled", t));
    for (int k = 1; k < sectors; k++) begin
      arm_at[t][k] = sector_cycle(t, k - 1, codewords[t] - 1, 63 + 24);
    end
    probe = sector_cycle(t, sectors - 1, 0, 63) + probe_delay;
    if (probe + 30 > release_at) release_at = probe + 30;
    limit = sector_cycle(t, sectors - 1, codewords[t] - 1, 63) + 6000;
    if (limit > deadline) deadline = limit;
  end

  // SECTOR_ARM after each sector but the last, in the order the arms fall due
  pending = 0;
  for (int t = 0; t < NT; t++) if (twice[t]) pending += sectors - 1;
  while (pending > 0) begin
    for (int t = 0; t < NT; t++) begin
      if (!twice[t] || armed[t] >= sectors || cycle < arm_at[t][armed[t]]) continue;
      apb_write(track_addr(t, R_TRK_CTRL), run_ctrl(t) | (1 << F_CTRL_SECTOR_ARM));
      armed[t]++;
      pending--;
    end
    if (pending > 0) @(posedge clk);
  end

  // the first sector's last row must still wait when the last sector's row 0
  // is decided, or the phase did not reach the case
  for (int t = 0; t < NT; t++) begin
    if (!twice[t]) continue;
    wait_until(sector_cycle(t, sectors - 1, 0, 63) + probe_delay);
    if (!sb.seen.exists(rft_tb_scoreboard::key(t, codewords[t] - 1))) queued++;
  end
  wait_until(release_at);
  ready_mode = ReadyAlways;
  finish_phase();

  check(sb.timeouts == timeouts_before, $sformatf(
        "%0d segments sent as TIMEOUT", sb.timeouts - timeouts_before));
  check(sb.overflow_rows == overflows_before, $sformatf(
        "%0d rows flagged OVERFLOW", sb.overflow_rows - overflows_before));
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  for (int t = 0; t < NT; t++) begin
    apb_read_check(count_addr(t, EVT_LATE_DROP), 32'h0);
    apb_read_check(count_addr(t, EVT_OVERFLOW), 32'h0);
    apb_read_check(count_addr(t, EVT_SYNC_FOUND), twice[t] ? sectors : 1);
  end
endtask

// Track 2 reads two sectors of two rows while its lane-mates read six rows,
// and then every track reads two sectors of two rows
task automatic test_deskew_epoch();
  bit twice  [NT];
  int queued;
  check(NT >= 4, "the deskew test needs four tracks");
  if (NT < 4) return;
  for (int t = 0; t < NT; t++) twice[t] = (t == 2);
  deskew_phase(twice, 2, 2, 6, 0, 30, queued);
  check(queued == 1, "track 2's first sector had left when its second sector's row 0 arrived");
  for (int t = 0; t < NT; t++) twice[t] = 1'b1;
  deskew_phase(twice, 2, 2, 2, 0, 30, queued);
  check(queued > 0, "no first sector was still queued when its track's second row 0 arrived");
  $display("deskew: %0d of %0d tracks had their first sector queued in the second phase", queued,
           NT);
endtask

// Track 2 reads three sectors of one row, enabled 1,500 cycles after its
// lane-mates, which read eight rows, so that its first sector lines up with
// their row 6 behind a backlog. A popped segment leaves the stream within 14
// beats, so a first sector that has not left 14 ready periods after the third
// sector's row 0 was decided still sat in its ring at that time.
task automatic test_deskew_third();
  bit twice  [NT];
  int queued;
  check(NT >= 4, "the deskew test needs four tracks");
  if (NT < 4) return;
  for (int t = 0; t < NT; t++) twice[t] = (t == 2);
  deskew_phase(twice, 3, 1, 8, 1500, 30 + 14 * 40, queued);
  check(queued == 1, "track 2's first sector had left when its third sector's row 0 arrived");
  $display("deskew: track 2's first sector %0s queued at its third sector's row 0",
           queued == 1 ? "was" : "was not");
endtask
