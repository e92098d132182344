// Corner cases of the register port, track restarts, the post-processor, the
// offset DAC and the output checkers

task automatic run_corner_test(output bit known);
  known = 1'b1;
  case (test_name)
    "apb_reset_hold": test_apb_reset_hold();
    "enable_blip": test_enable_blip();
    "ppp_mark_flags": test_ppp_mark_flags();
    "fe_hold_band": test_fe_hold_band();
    "out_late_pop": test_out_late_pop();
    "out_lone_passes": test_out_lone_passes();
    "out_mixed_sectors": test_out_mixed_sectors();
    default: known = 1'b0;
  endcase
endtask

//---------------------------------------------------------------------------
// APB transfer held through a block reset
//---------------------------------------------------------------------------

localparam int HeldAnswerLimit = 40;
localparam logic [31:0] OutCfgReset = 32'h40;

// One held transfer. The requester drives the setup phase in cycle S and
// keeps every signal until pready. With early set, rst_n is already low and
// rises so that the setup phase lands in the last cycle of reset, one edge
// before the block leaves it. Otherwise rst_n falls in cycle S + fall for
// low_cycles edges. Returns whether pready came within the limit.
task automatic held_transfer(input logic [17:0] addr, input bit is_write, input logic [31:0] wdata,
                             input int fall, input int low_cycles, input bit early,
                             output bit answered, output bit error, output logic [31:0] rdata);
  int waited = 0;
  if (early) begin
    #(DriveDelay);
    assert_reset();
    repeat (low_cycles) @(posedge clk);
    #(ClockPeriod * 0.2);
    fork
      release_reset();
      begin
        @(posedge clk);
        #(DriveDelay);
        apb_bus.psel = 1'b1;
        apb_bus.penable = 1'b0;
        apb_bus.pwrite = is_write;
        apb_bus.paddr = addr;
        apb_bus.pwdata = wdata;
      end
    join
    #(DriveDelay);
    apb_bus.penable = 1'b1;
  end else begin
    #(DriveDelay);
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = is_write;
    apb_bus.paddr = addr;
    apb_bus.pwdata = wdata;
    if (fall == 0) begin
      #(ClockPeriod * 0.2);
      assert_reset();
    end
    @(posedge clk);
    #(DriveDelay);
    apb_bus.penable = 1'b1;
    if (fall == 1) begin
      #(ClockPeriod * 0.2);
      assert_reset();
    end
    repeat (low_cycles) @(posedge clk);
    #(ClockPeriod * 0.2);
    release_reset();
  end

  // pready within the limit, counted from the first cycle out of reset
  answered = pready;
  while (!answered && waited < HeldAnswerLimit) begin
    @(posedge clk);
    waited++;
    answered = pready;
  end
  error = pslverr;
  rdata = prdata;
  #(DriveDelay);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  @(posedge clk);
endtask

// Every held transfer must be answered after the release, either as a
// completed transfer or refused with PSLVERR, and a refused write changes
// no register. The port must then serve normal transfers. A port that hangs
// is reset with psel low so that the remaining cases still run.
task automatic test_apb_reset_hold();
  rft_tb_rng pick = new(64'(seed) * 811 + 3);
  int hangs = 0;
  int cases = 0;
  int refused = 0;
  clear_plan();
  for (int kind = 0; kind < 3; kind++) begin
    for (int early = 0; early < 2; early++) begin
      for (int fall = 0; fall < (early != 0 ? 1 : 2); fall++) begin
        for (int low = 1; low <= 6; low++) begin
          int           g = int'(pick.below(NT));
          logic  [17:0] addr;
          logic  [31:0] wdata;
          logic  [31:0] rdata;
          logic  [31:0] value;
          bit           is_write;
          bit           answered;
          bit           error;
          string        what;
          case (kind)
            0: begin
              addr = global_addr(R_GLB_OUT_CFG);
              is_write = 1'b1;
              wdata = 32'h10 + pick.below(200);
            end
            1: begin
              addr = track_addr(g, R_TRK_IRQ_ENABLE);
              is_write = 1'b0;
              wdata = 32'h0;
            end
            default: begin
              addr = track_addr(g, R_TRK_IRQ_ENABLE);
              is_write = 1'b1;
              wdata = 32'h1 + pick.below(32'hFFFE);
            end
          endcase
          what = $sformatf(
              "%s of %05h, %s, rst_n low for %0d cycles",
              is_write ? "write" : "read",
              addr,
              early != 0 ? "setup phase in the last cycle of reset" : $sformatf(
                  "rst_n falling in S + %0d", fall
              ),
              low
          );

          // registers away from their reset values before the reset
          apb_write(global_addr(R_GLB_OUT_CFG), 32'h33);
          apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h5A5A);
          idle(int'(pick.below(4)));
          cases++;
          held_transfer(addr, is_write, wdata, fall, low, early[0], answered, error, rdata);
          check(answered, $sformatf(
                "held %s: no pready within %0d cycles of the release", what, HeldAnswerLimit));
          if (!answered) begin
            hangs++;
            apply_reset(4);
            continue;
          end
          if (error) refused++;

          // a completed write took its value, a refused one changed nothing
          apb_read(addr, value);
          if (is_write) begin
            logic [31:0] reset_value = (kind == 0) ? OutCfgReset : 32'h0;
            logic [31:0] mask = (kind == 0) ? 32'hFF : 32'hFFFF;
            logic [31:0] want = error ? reset_value : wdata;
            check(((value ^ want) & mask) == 0, $sformatf(
                  "held %s answered with PSLVERR %0d: register reads %08h, expected %08h",
                  what,
                  error,
                  value,
                  want
                  ));
          end else begin
            check(rdata == 32'h0, $sformatf(
                  "held %s answered with PSLVERR %0d and data %08h, expected the reset value 0",
                  what,
                  error,
                  rdata
                  ));
          end

          // normal transfers afterwards
          apb_read_check(global_addr(R_GLB_ID), RDC_ID_VALUE);
          apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h0F0F);
          apb_read_check(track_addr(g, R_TRK_IRQ_ENABLE), 32'h0F0F, 32'hFFFF);
          apb_write(global_addr(R_GLB_OUT_CFG), OutCfgReset);
          apb_read_check(global_addr(R_GLB_OUT_CFG), OutCfgReset, 32'hFF);
        end
      end
    end
  end
  $display("held transfers: %0d cases, %0d answered with PSLVERR, %0d never answered", cases,
           refused, hangs);
endtask

//---------------------------------------------------------------------------
// ENABLE low for a few cycles
//---------------------------------------------------------------------------

// Every track reads silence, then TRK_CTRL is written 0 and the next
// transfer, gap cycles later, sets ENABLE again, which then takes effect
// once the cleared ENABLE has been applied for 32 cycles. The sector that
// follows has a broken sync mark and a window that closes on the mark's last
// decision, so its rows are flywheeled from the arming and must hold the
// written bits.
task automatic enable_blip_phase(int gap[NT], int silence);
  longint limit;
  clear_plan();
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (enabled_now[g]) apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    enabled_now[g] = 1'b0;
    role[g] = RoleData;
    rate[g] = 50.0;
    codewords[g] = 3;
    window_auto[g] = 1'b1;
    corrupt_sync[g] = 1'b1;
    start_reg[g] = (g * 3917 + silence) % 65536;
  end
  for (int g = 0; g < NT; g++) configure_track(g);

  // silence after a first rising ENABLE
  for (int g = 0; g < NT; g++) begin
    chan[g].quiet();
    apb_write(track_addr(g, R_TRK_CTRL), run_ctrl(g));
    enabled_now[g] = 1'b1;
  end
  idle(silence);

  // the short low phase, then the sector from the new arming
  for (int g = 0; g < NT; g++) begin
    longint low_from;
    apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
    low_from = write_effect_cycle();
    idle(gap[g]);
    enable_track(g);
    $display("track %0d: ENABLE written low in cycle %0d for %0d cycles, applied low for %0d", g,
             low_from, write_effect_cycle() - low_from, enable_effect_cycle(g) - low_from);
    place_sector(g, FirstCell + skew_bits[g]);
    sb.expect_unsync(g, 0, codewords[g] - 1);
  end
  limit = cycle + 400;
  for (int g = 0; g < NT; g++) begin
    while (!run_seen[g] && cycle < limit) @(posedge clk);
    check(run_seen[g], $sformatf("track %0d sends no front-end word after it was enabled", g));
  end
  deadline = cycle;
  for (int g = 0; g < NT; g++) begin
    longint done = decision_cycle(g, first_cell[g] + sector[g].bits.size());
    if (done > deadline) deadline = done;
  end
  deadline += 4000;
  finish_phase();

  // flywheeled rows are erased, but their bits are the written ones
  for (int g = 0; g < NT; g++) begin
    for (int r = 0; r < codewords[g]; r++) begin
      int k = rft_tb_scoreboard::key(g, r);
      if (!sb.seen.exists(k)) continue;
      check(sb.seen_data[k*8] == sector[g].words[r], $sformatf(
            "track %0d row %0d after ENABLE written low for %0d cycles: bits %016h, written %016h",
            g,
            r,
            gap[g] + 4,
            sb.seen_data[k*8],
            sector[g].words[r]
            ));
    end
  end
endtask

task automatic test_enable_blip();
  rft_tb_rng pick = new(64'(seed) * 977 + 5);
  int gap[NT];
  // reference with ENABLE low for ten cycles or more
  for (int g = 0; g < NT; g++) gap[g] = 8 + int'(pick.below(4));
  enable_blip_phase(gap, 400 + int'(pick.below(501)));
  for (int round = 0; round < 2; round++) begin
    for (int g = 0; g < NT; g++) gap[g] = int'(pick.below(3));
    enable_blip_phase(gap, 400 + int'(pick.below(501)));
  end
endtask

//---------------------------------------------------------------------------
// Post-processor after a flagged resync mark
//---------------------------------------------------------------------------

localparam int FlagRow = 2;
localparam int WrongBit = 30;
localparam int FlipRel = 5;
localparam int FlipThresh = 200;

// Frames of a track whose samples are pulled towards the media with one
// codeword bit inverted. weight 0 leaves the written bits, 1 writes the
// inverted bit. The media are rebuilt in two copies without jitter, which
// is also how the track itself was written in this test.
function automatic void pull_bit(int g, int row, int position, real weight);
  rft_tb_track right = new(g, 64'(seed));
  rft_tb_track wrong = new(g, 64'(seed));
  real         strobe0 = real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0;
  real         start;
  int          flipped = sector[g].position(row, position);
  int          first = frame_at_bit(g, row, position) - 12;
  int          forced = 0;
  start = strobe0 + (real'(first_cell[g]) - phase[g] + placement_offset(g)) * chan[g].bit_period;
  right.bit_period = chan[g].bit_period;
  wrong.bit_period = chan[g].bit_period;
  right.pw50 = chan[g].pw50;
  wrong.pw50 = chan[g].pw50;
  right.amp = chan[g].amp;
  wrong.amp = chan[g].amp;
  right.afe_width = chan[g].afe_width;
  wrong.afe_width = chan[g].afe_width;
  right.start_grid(run_frame[g], start, 1);
  wrong.start_grid(run_frame[g], start, 1);
  foreach (sector[g].bits[i]) begin
    right.push_bit(sector[g].bits[i]);
    wrong.push_bit((i == flipped) ? !sector[g].bits[i] : sector[g].bits[i]);
  end
  for (int frame = first; frame < first + 24; frame++) begin
    real v0 = right.readback(real'(frame));
    real v1 = wrong.readback(real'(frame));
    real v = v0 + weight * (v1 - v0);
    int  code;
    if (v1 - v0 < 0.5 && v0 - v1 < 0.5) continue;
    code = (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
    if (code > 120) code = 120;
    if (code < -120) code = -120;
    chan[g].add_clip(frame, code);
    forced++;
  end
  check(forced > 0, $sformatf("track %0d: no sample forced around row %0d bit %0d", g, row, position
        ));
endfunction

// A resync mark before every codeword. On track 0 the first bit of the mark
// before row 2 carries a saturated sample, so framing carries ERASE and
// FREEZE from the mark into bit 0 of row 2, and bit 30 of row 2 is decided
// wrong. Only the codeword's own decisions count, so the single flip must
// correct bit 30 with reliability REL and PARITY 2.
task automatic test_ppp_mark_flags();
  int            g = 0;
  int            mark = -1;
  int            clip_frame;
  int            flag_position;
  int            k;
  bit     [63:0] want;
  bit     [63:0] hard;
  int            parity;
  int            reliability;
  longint        limit;
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE), 32'h1_01_01);
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'h4), 32'h1_00_01);
  apb_write(global_addr(R_GLB_PPP_CFG), (1 << PppEnable) | (FlipRel << 8) | FlipThresh);
  clear_plan();
  sb.new_phase();
  sb.corrections_ok = 1'b1;
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 4;
    resync_every[t] = 1;
    start_reg[t] = (t * 5021) % 65536;
  end
  for (int t = 0; t < NT; t++) begin
    configure_track(t);
    chan[t].jitter = 0.0;
    chan[t].jitter_close = 0.0;
    chan[t].width_noise = 0.0;
    chan[t].width_close = 0.0;
  end
  for (int t = 0; t < NT; t++) begin
    enable_track(t);
    place_sector(t, FirstCell);
  end

  foreach (sector[g].resync_row[i]) if (sector[g].resync_row[i] == FlagRow) mark = i;
  check(mark >= 0, $sformatf("no resync mark before row %0d", FlagRow));
  if (mark < 0) return;
  clip_frame = int'($floor(
      cell_time(
          g, sector[g].resync_start[mark]
      ) - phase[g] * chan[g].bit_period + 0.5 * chan[g].bit_period
  ));
  chan[g].add_clip(clip_frame, 127);
  // the flag rides with the main tap, FIR_TAPS / 2 words behind the newest
  flag_position = FIR_TAPS / 2 - det_delay[g];
  $display("saturated sample in frame %0d, flagged decision at mark bit %0d", clip_frame,
           flag_position);
  check(flag_position >= 0 && flag_position < ResyncLen, $sformatf(
        "the flagged decision falls at bit %0d of the mark", flag_position));
  pull_bit(g, FlagRow, WrongBit, 0.7);
  sb.allow_erasure(g, FlagRow, 4'b0001);
  sb.allow_errors(g, FlagRow, FlagRow);

  limit = cycle + 400;
  for (int t = 0; t < NT; t++) begin
    while (!run_seen[t] && cycle < limit) @(posedge clk);
    check(run_seen[t], $sformatf("track %0d sends no front-end word after it was enabled", t));
  end
  deadline = cycle;
  for (int t = 0; t < NT; t++) begin
    longint done = decision_cycle(t, first_cell[t] + sector[t].bits.size());
    if (done > deadline) deadline = done;
  end
  deadline += 4000;
  finish_phase();

  k = rft_tb_scoreboard::key(g, FlagRow);
  check(sb.seen.exists(k), $sformatf("track %0d row %0d never sent", g, FlagRow));
  if (sb.seen.exists(k)) begin
    want = sector[g].words[FlagRow];
    hard = sb.seen_data[k*8];
    parity = int'(sb.seen_user[k*8][rft_tb_scoreboard::TuParityLsb+:2]);
    reliability = int'(sb.seen_data[k*8+1+WrongBit/16][4*(WrongBit%16)+:4]);
    check(parity == rft_tb_scoreboard::ParCorrected && hard == want && reliability == FlipRel,
          $sformatf(
          "track %0d row %0d: PARITY %0d, bits %016h (bit %0d %0d, written %0d) with reliability %0d; expected PARITY 2, the written bits and reliability %0d",
          g,
          FlagRow,
          parity,
          hard,
          WrongBit,
          hard[WrongBit],
          want[WrongBit],
          reliability,
          FlipRel
          ));
  end
  apb_read_check(count_addr(g, EVT_CORRECTED), 32'h1);
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
endtask

//---------------------------------------------------------------------------
// Offset code of a held DC loop
//---------------------------------------------------------------------------

localparam int HoldDcShift = 5;
localparam int HoldTrials = 40;

// ADC codes of track 0's slot by frame, and its offset updates on the AFE
// bus, as the ports carry them
int hold_codes[int];
longint hold_update_cycle[$];
int hold_update_code[$];
bit hold_watch = 1'b0;

always @(posedge clk) begin
  if (hold_watch && rst_n && !in_reset) begin
    if (adc_frame[0]) hold_codes[frame_of(cycle)] = int'($signed(adc_sample[7:0]));
    if (afe_valid[0] && afe_track[1:0] == 2'd0) begin
      hold_update_cycle.push_back(cycle);
      hold_update_code.push_back(int'($signed(afe_offset[7:0])));
    end
  end
end

// The DC loop of the front end chapter on track 0's ADC codes, with
// hysteresis changes that take effect in stage 4 from a given cycle. The
// codes it sends are compared with the AFE bus.
longint hold_on_at[$];
longint hyst_at[$];
int hyst_value[$];

function automatic int hyst_in_stage4(longint at);
  int value = 0;
  foreach (hyst_at[i]) if (at >= hyst_at[i]) value = hyst_value[i];
  return value;
endfunction

task automatic test_fe_hold_band();
  int               g = 0;
  rft_tb_rng        pick = new(64'(seed) * 331 + 9);
  logic      [31:0] ctrl;
  longint           estimate;
  int               code;
  int               expected_codes                  [$];
  longint           expected_cycles                 [$];
  int               first_frame;
  int               last_frame;
  int               delay;
  int               mismatches = 0;
  clear_plan();
  ctrl = 0;
  ctrl[F_CTRL_ENABLE] = 1'b1;
  ctrl[F_CTRL_EUCLID] = 1'b1;
  ctrl[F_CTRL_DC_LOOP_EN] = 1'b1;
  chan[g].dc = 7.3;
  // no transition is ever pushed, so the track carries the offset and noise
  chan[g].noise = 3.0;
  apb_write(track_addr(g, R_FE_DC), 32'h6000 | (HoldDcShift << 8));
  // no dropout on the weak noise
  apb_write(track_addr(g, R_FE_DROPOUT), 32'h0004_2000);
  apb_write(track_addr(g, R_AGC_LOOP), 3 << F_AGC_OFS_HYST_LSB);
  hyst_at.push_back(write_effect_cycle());
  hyst_value.push_back(3);
  hold_watch = 1'b1;
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  enabled_now[g] = 1'b1;
  find_run_start(g, write_effect_cycle());
  chan[g].start_grid(run_frame[g], 0.0, 64'(seed) + 17);
  idle(2000);

  // hold the loop, narrow the band, and release again
  for (int trial = 0; trial < HoldTrials; trial++) begin
    idle(60 + int'(pick.below(200)));
    ctrl[F_CTRL_ADAPT_HOLD] = 1'b1;
    apb_write(track_addr(g, R_TRK_CTRL), ctrl);
    hold_on_at.push_back(write_effect_cycle());
    idle(int'(pick.below(12)));
    apb_write(track_addr(g, R_AGC_LOOP), 0);
    hyst_at.push_back(write_effect_cycle());
    hyst_value.push_back(0);
    idle(12);
    apb_write(track_addr(g, R_AGC_LOOP), 3 << F_AGC_OFS_HYST_LSB);
    hyst_at.push_back(write_effect_cycle());
    hyst_value.push_back(3);
    ctrl[F_CTRL_ADAPT_HOLD] = 1'b0;
    apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  end
  idle(100);
  hold_watch = 1'b0;

  // The loop of the front end chapter until the first hold. The sample of
  // frame n is at the port in cycle 4n, in stage 4 in cycle 4n + 4 + d, and
  // its code reaches the AFE bus in cycle 4n + 6 + d when it differs from
  // the one sent before. Words in flight when ADAPT_HOLD changes may see
  // either value, so the held part is left to the front end's checker,
  // whose a_code_band asserts the band of every code against the estimate.
  delay = front_end_delay(cycle);
  estimate = 0;
  code = 0;
  first_frame = run_frame[g];
  last_frame = first_frame;
  foreach (hold_codes[frame]) if (frame > last_frame) last_frame = frame;
  for (int frame = first_frame; frame <= last_frame; frame++) begin
    longint stage4 = longint'(frame) * FRAME_LEN + 4 + delay;
    longint hyst = longint'(hyst_in_stage4(stage4)) * 4096;
    int x;
    longint rh;
    longint xq;
    bit in_band;
    if (!hold_codes.exists(frame) || stage4 >= hold_on_at[0]) continue;
    x  = hold_codes[frame];
    rh = (2 * (estimate - longint'(code) * 65536) + 32768) >>> 16;
    xq = 2 * x - rh;
    if (xq > 511) xq = 511;
    if (xq < -512) xq = -512;
    if (x != 127 && x != -128) estimate = estimate + xq * (1 << (15 - HoldDcShift));
    in_band = estimate >= longint'(code) * 65536 - hyst
        && estimate < longint'(code + 1) * 65536 + hyst;
    if (!in_band) begin
      code = int'(estimate >>> 16);
      expected_codes.push_back(code);
      expected_cycles.push_back(stage4 + 2);
    end
  end
  $display("offset loop: %0d code changes before the first hold", expected_codes.size());

  // every change on the AFE bus in the track's next slot, and no other
  foreach (expected_codes[i]) begin
    bit found = 1'b0;
    foreach (hold_update_cycle[j]) begin
      if (hold_update_cycle[j] == expected_cycles[i] && hold_update_code[j] == expected_codes[i])
        found = 1'b1;
    end
    if (!found) begin
      mismatches++;
      if (mismatches <= 8)
        fail($sformatf(
             "offset code %0d due on the AFE bus in cycle %0d, not sent then",
             expected_codes[i],
             expected_cycles[i]
             ));
    end
  end
  foreach (hold_update_cycle[j]) begin
    bit found = 1'b0;
    if (hold_update_cycle[j] < longint'(first_frame) * FRAME_LEN + 8) continue;
    if (hold_update_cycle[j] >= hold_on_at[0]) continue;
    foreach (expected_cycles[i]) begin
      if (hold_update_cycle[j] == expected_cycles[i] && hold_update_code[j] == expected_codes[i])
        found = 1'b1;
    end
    if (!found) begin
      mismatches++;
      if (mismatches <= 8)
        fail($sformatf(
             "offset code %0d sent in cycle %0d, not expected",
             hold_update_code[j],
             hold_update_cycle[j]
             ));
    end
  end
  checks += expected_codes.size() + hold_update_cycle.size();
  apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
  enabled_now[g] = 1'b0;
endtask

//---------------------------------------------------------------------------
// Output checker cases
//---------------------------------------------------------------------------

// Pops of a lane while it reads beats 0 to 3 of a segment. Only the read of
// beat 4 pops its own segment, so each of these drops another slot's segment.
int read_pops[NUM_LANES];

`ifndef RFT_TB_PORTS_ONLY
generate
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_read_pops
    initial read_pops[lane] = 0;
    always @(posedge clk) begin
      if (rst_n && u_dut.g_lane[lane].u_lane.seg_rd_req && u_dut.g_lane[lane].u_lane.seg_pop
          && u_dut.g_lane[lane].u_lane.seg_rd_beat < 3'd4)
        read_pops[lane]++;
    end
  end
endgenerate
`endif

function automatic int all_read_pops();
  int sum = 0;
  foreach (read_pops[lane]) sum += read_pops[lane];
  return sum;
endfunction

localparam int LatePopRounds = 16;

// Two tracks, the second with a 16-bit resync mark before every second
// codeword, so it falls behind by 16 bits every two rows, lags past the
// skew limit of 32 and has its late segments dropped. A late segment is
// dropped while the lane reads the other slot's segment when the lag is a
// whole number of codewords and a bit or two more, so the rounds start the
// second track 0 to 15 bits after the first, which gives every lag modulo
// 16 bits once. The post-processor is on.
task automatic test_out_late_pop();
  int lagging = 1;
  int pops_before;
  int rounds_hit = 0;
  check(NT >= 2, "the late pop test needs two tracks");
  if (NT < 2) return;
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE), 32'h1_01_01);
  apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'h4), 32'h1_00_01);
  apb_write(global_addr(R_GLB_PPP_CFG), (1 << PppEnable) | (3 << 8) | 4);
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h20);
  for (int round = 0; round < LatePopRounds; round++) begin
    int timeouts_before = sb.timeouts;
    clear_plan();
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = 80.0;
      codewords[t] = 12;
      skew_bits[t] = 0;
      resync_every[t] = 0;
      start_reg[t] = (t * 7717) % 65536;
    end
    skew_bits[lagging] = round;
    resync_every[lagging] = 2;
    apb_write(count_addr(lagging, EVT_LATE_DROP), 32'h0);
    pops_before = all_read_pops();
    sb.corrections_ok = 1'b1;
    start_phase();
    sb.allow_unsync(lagging, 0, codewords[lagging] - 1);
    sb.allow_errors(lagging, 0, codewords[lagging] - 1);
    finish_phase();
    check(sb.timeouts > timeouts_before, $sformatf(
          "round %0d: no segment of the lagging track timed out", round));
    apb_read_check(count_addr(lagging, EVT_LATE_DROP), sb.timeouts - timeouts_before);
    $display("late pop, track 1 %0d bits behind: %0d TIMEOUT rows, %0d drops during a read", round,
             sb.timeouts - timeouts_before, all_read_pops() - pops_before);
    if (all_read_pops() > pops_before) rounds_hit++;
  end
`ifndef RFT_TB_PORTS_ONLY
  check(rounds_hit > 0, "no late segment was dropped while the lane read beats 0 to 3");
`endif
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
  apb_write(global_addr(R_GLB_OUT_CFG), OutCfgReset);
endtask

// A lone track reads three sectors of one row, armed one after the other.
// No other track takes part, so each sector is a pass of its own and its
// row 0 follows the row 0 of the sector before.
task automatic test_out_lone_passes();
  int g = 0;
  int sectors = 3;
  clear_plan();
  role[g] = RoleData;
  rate[g] = 80.0;
  codewords[g] = 1;
  start_phase();
  // the first sector was placed by start_phase, so place all three again
  sb.new_phase();
  sb.rebased[g] = 1'b1;
  chan[g].quiet();
  place_sectors(g, sectors);
  for (int k = 1; k < sectors; k++) begin
    wait_until(sector_cycle(g, k - 1, 0, 63 + 24));
    apb_write(track_addr(g, R_TRK_CTRL), run_ctrl(g) | (1 << F_CTRL_SECTOR_ARM));
  end
  deadline = sector_cycle(g, sectors - 1, 0, 63) + 4000;
  finish_phase();
  check(sb.segments == sectors, $sformatf(
        "%0d segments for %0d one-row sectors", sb.segments, sectors));
  apb_read_check(count_addr(g, EVT_SYNC_FOUND), sectors);
  apb_read_check(count_addr(g, EVT_LATE_DROP), 32'h0);
endtask

localparam int MixedRounds = 4;
localparam int MixedLateLimit = 230;
localparam int MixedLateSkew = 200;

// Several phases on the full build: each track reads a sector of its own
// length, starting up to 400 bits after the first, under a random skew limit
// and random stalls, and every track is disabled between the phases. The
// stream is checked by the bound checkers and the scoreboard's structure
// checks only, because tracks beyond the skew limit lose segments. A track
// may start after every other track has finished, and then its sector opens
// a new pass at row 0.
//
// The last phase starts a few tracks 200 to 207 bits after the others under a
// skew limit of 230. They find their marks after row 1 has started, so they join with
// B = 0, their rows 0 and 1 are dropped late and their row 2 is the first
// they send. Each of them has read a sector in the phase before.
task automatic test_out_mixed_sectors();
  rft_tb_rng pick = new(64'(seed) * 463 + 1);
  int late[3];
  late[0] = NT / 8 + 1;
  late[1] = NT / 2 + 1;
  late[2] = NT - 6;
  for (int round = 0; round <= MixedRounds; round++) begin
    bit last = round == MixedRounds;
    int limit = last ? MixedLateLimit : 16 + int'(pick.below(240));
    apb_write(global_addr(R_GLB_OUT_CFG), limit);
    clear_plan();
    ready_mode = ReadyRandom;
    ready_low_permille = last ? 50 : 100 + int'(pick.below(400));
    for (int g = 0; g < NT; g++) begin
      role[g] = pick.below(8) == 0 ? RoleOff : RoleData;
      rate[g] = 80.0;
      codewords[g] = 1 + int'(pick.below(4));
      skew_bits[g] = int'(pick.below(401));
      start_reg[g] = int'(pick.below(65536));
      if (last) begin
        role[g] = RoleData;
        codewords[g] = 4;
        skew_bits[g] = int'(pick.below(16));
      end
    end
    foreach (late[i]) begin
      if (round >= MixedRounds - 1) role[late[i]] = RoleData;
      if (last) begin
        skew_bits[late[i]] = MixedLateSkew + int'(pick.below(8));
        apb_write(count_addr(late[i], EVT_LATE_DROP), 32'h0);
      end
    end
    start_phase();
    for (int g = 0; g < NT; g++) begin
      if (role[g] != RoleData) continue;
      sb.expect_lenient(g);
      sb.rebased[g] = 1'b1;
    end
    wait_until(deadline);
    ready_mode = ReadyAlways;
    idle(600);
    sb.finish_phase();
    $display("mixed sectors, round %0d: skew limit %0d, %0d segments so far, %0d timed out", round,
             limit, sb.segments, sb.timeouts);
  end

  // the late tracks lost rows 0 and 1 and sent the others
  foreach (late[i]) begin
    int g = late[i];
    for (int r = 0; r < 4; r++) begin
      int k = rft_tb_scoreboard::key(g, r);
      bit sent = sb.seen.exists(k) && !sb.seen_user[k*8][rft_tb_scoreboard::TuTimeout];
      check(sent == (r >= 2), $sformatf(
            "track %0d, %0d bits late: row %0d %s", g, skew_bits[g], r, sent ? "sent" : "not sent"
            ));
    end
    apb_read_check(count_addr(g, EVT_LATE_DROP), 32'h2);
  end
  check(sb.segments > 0, "no segment sent");
  apb_write(global_addr(R_GLB_OUT_CFG), OutCfgReset);
endtask
