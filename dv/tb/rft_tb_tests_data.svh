// Data-path tests: framing recovery, scheduler cases, resets and registers

task automatic run_data_test(output bit known);
  known = 1'b1;
  case (test_name)
    "loss_of_sync": test_loss_of_sync();
    "dead_track_ref": test_dead_track_ref();
    "reset_arm": test_reset_arm();
    "ctx_reset": test_ctx_reset();
    "late_drop": test_late_drop();
    "count_saturate": test_count_saturate();
    "late_start": test_late_start();
    "irq_events": test_irq_events();
    "ppp_correct": test_ppp_correct();
    "ppp_toggle": test_ppp_toggle();
    "stall_unsync": test_stall_unsync();
    "write_loopback": test_write_loopback();
    "write_underrun": test_write_underrun();
    "write_tlast": test_write_tlast();
    "overflow_lead": test_overflow_lead();
    "write_reset": test_write_reset();
    "flywheel_ahead": test_flywheel_ahead();
    default: known = 1'b0;
  endcase
endtask

function automatic logic [31:0] run_ctrl(int g);
  logic [31:0] ctrl = 0;
  ctrl[F_CTRL_ENABLE] = 1'b1;
  ctrl[F_CTRL_EUCLID] = euclid[g];
  ctrl[F_CTRL_DC_LOOP_EN] = dc_loop[g];
  return ctrl;
endfunction

function automatic longint codeword_cycle(int g, int row, int position);
  return decision_cycle(g, first_cell[g] + sector[g].position(row, position));
endfunction

function automatic logic [17:0] count_addr(int g, int code);
  return track_addr(g, R_COUNT_BASE + 12'(4 * code));
endfunction

// Each status bit must match its counter, and enabling that bit alone must
// raise irq exactly when it is set. Every other enable is low. An event that
// arrives while its bit is being checked (a dropout on a track whose sector
// has ended, say) leaves that bit unchecked.
task automatic check_irq_per_event(int g);
  logic [31:0] earlier;
  logic [31:0] later;
  logic [31:0] count;
  bit          seen;
  int          settled = 0;
  for (int e = 0; e < EVT_W; e++) begin
    apb_read(track_addr(g, R_TRK_IRQ_STATUS), earlier);
    apb_read(count_addr(g, e), count);
    apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h1 << e);
    idle(4);
    seen = irq;
    apb_read(track_addr(g, R_TRK_IRQ_STATUS), later);
    if (earlier[e] != later[e]) continue;
    settled++;
    check(later[e] == (count != 0), $sformatf(
          "track %0d event %0d: status %0d with count %0d", g, e, later[e], count));
    check(seen == later[e], $sformatf(
          "track %0d event %0d: irq %0d with status %0d enabled", g, e, seen, later[e]));
  end
  check(settled >= EVT_W - 2, $sformatf(
        "track %0d: only %0d status bits held still while they were checked", g, settled));
  apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'h0);
  idle(4);
  check(!irq, $sformatf("irq high after the enables of track %0d were cleared", g));
endtask

// Two tracks miss resync marks in a sector with a mark before every
// codeword. Track 1 declares loss of sync at its second miss (N = 2) and
// track 2 at its first (N = 1, its second miss raises RESYNC_MISS only).
// Both rejoin at the intact mark in front of row 3.
task automatic test_loss_of_sync();
  int two = 1;
  int one = 2;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 8;
    resync_every[t] = 1;
    start_reg[t] = (t * 6007) % 65536;
  end
  loss_count[two]   = 2;
  resync_flips[two] = 32'h3;
  loss_count[one]   = 1;
  resync_flips[one] = 32'h3;
  start_phase();
  sb.expect_unsync(two, 2, 2);
  sb.expect_resync(two, 3);
  sb.expect_unsync(one, 1, 2);
  sb.expect_resync(one, 3);

  // flywheeling with loss of sync, then found again
  wait_until(codeword_cycle(two, 2, 40));
  apb_read_check(track_addr(two, R_TRK_STATUS), 32'h1D, 32'h1F);
  apb_read_check(track_addr(one, R_TRK_STATUS), 32'h1D, 32'h1F);
  wait_until(codeword_cycle(two, 4, 40));
  apb_read_check(track_addr(two, R_TRK_STATUS), 32'h13, 32'h1F);
  apb_read_check(track_addr(one, R_TRK_STATUS), 32'h13, 32'h1F);
  finish_phase();

  for (int t = 0; t < NT; t++) begin
    bit missed = (t == one || t == two);
    apb_read_check(count_addr(t, EVT_SYNC_FOUND), 32'h1);
    apb_read_check(count_addr(t, EVT_RESYNC_FOUND), missed ? 5 : 7);
    apb_read_check(count_addr(t, EVT_RESYNC_MISS), missed ? 2 : 0);
    apb_read_check(count_addr(t, EVT_LOSS_OF_SYNC), missed ? 1 : 0);
    apb_read_check(count_addr(t, EVT_PARITY_FAIL), 32'h0);
    apb_read_check(track_addr(t, R_TRK_STATUS), 32'h1, 32'h1F);
  end
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  check_irq_per_event(two);
  check_irq_per_event(one);
endtask

// Track 2 dies in row 1 while its lane-mates run. After a reset the same
// sectors run again without track 2, and the lane-mates' decisions and
// segments must be the same in both runs.
task automatic test_dead_track_ref();
  int                 dead = 2;
  int unsigned        reference_decisions[NT][$];
  bit          [63:0] reference_data     [NT][$];
  bit          [31:0] reference_user     [NT][$];
  for (int run = 0; run < 2; run++) begin
    if (run > 0) begin
      apply_reset(6);
      sb.restart_stream();
    end
    clear_plan();
    for (int t = 0; t < NT; t++) sectors_done[t] = 0;
    for (int t = 0; t < NT; t++) begin
      if (t / TRACKS_PER_LANE != dead / TRACKS_PER_LANE) continue;
      role[t] = (t == dead && run == 1) ? RoleOff : RoleData;
      rate[t] = 50.0;
      codewords[t] = 5;
      start_reg[t] = (t * 7777) % 65536;
    end
    start_phase();
    if (run == 0) begin
      sb.allow_cut(dead, 1, 3);
      wait_until(codeword_cycle(dead, 1, 32));
      apb_write(track_addr(dead, R_TRK_CTRL), 32'h0);
      enabled_now[dead] = 1'b0;
      apb_read_check(track_addr(dead, R_TRK_CTRL), 32'h0);
    end
    finish_phase();
    check(sb.bit_errors == 0, $sformatf("run %0d: %0d bit errors", run, sb.bit_errors));

    for (int t = 0; t < NT; t++) begin
      bit [63:0] data[$];
      bit [31:0] user[$];
      int keep;
      if (role[t] != RoleData || t == dead) continue;
      sb.track_segments(t, data, user);
      keep = first_cell[t] + sector[t].position(codewords[t] - 1, 64) + det_delay[t];
      while (decision_log[t].size() > keep) void'(decision_log[t].pop_back());
      if (run == 0) begin
        reference_decisions[t] = decision_log[t];
        reference_data[t] = data;
        reference_user[t] = user;
        check(data.size() == 5 * codewords[t], $sformatf(
              "track %0d sent %0d beats beside the dead track", t, data.size()));
      end else begin
        int first = first_difference(decision_log[t], reference_decisions[t]);
        check(first < 0, $sformatf(
              "track %0d: decisions differ from decision %0d on without the dead track", t, first));
        check(data == reference_data[t] && user == reference_user[t], $sformatf(
              "track %0d: segments differ without the dead track", t));
      end
    end
  end
endtask

// SECTOR_ARM in the middle of row 2 of track 0. The track drops the codeword
// in progress, searches again and takes no part in later rows, and its
// lane-mates run on. A second sector on every track shows the recovery.
task automatic test_reset_arm();
  int g = 0;
  logic [31:0] ctrl;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 5;
    start_reg[t] = (t * 2221) % 65536;
  end
  start_phase();
  sb.allow_cut(g, 2, 2);
  wait_until(codeword_cycle(g, 2, 32));
  ctrl = run_ctrl(g);
  ctrl[F_CTRL_SECTOR_ARM] = 1'b1;
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  apb_read_check(track_addr(g, R_TRK_CTRL), run_ctrl(g));
  idle(8);
  apb_read_check(track_addr(g, R_TRK_STATUS), 32'h1, 32'h1F);
  finish_phase();
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  apb_read_check(count_addr(g, EVT_SYNC_FOUND), 32'h1);
  apb_read_check(count_addr(g, EVT_SYNC_MISS), 32'h0);

  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 3;
    start_reg[t] = (t * 2221) % 65536;
  end
  start_phase();
  finish_phase();
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  for (int t = 0; t < NT; t++) apb_read_check(count_addr(t, EVT_SYNC_FOUND), 32'h2);
endtask

// Context values of a track's store, from DET_CFG and DET_TARGET as the
// detector chapter gives them for a context reset
// Additive term that a Euclidean weight M*2^-S stands for, from the
// detector chapter's tables
function automatic int euclid_add(int mantissa, int shift);
  real table_e = 128.0 * $ln(2.0) * (8 + shift);
  real table_m = 128.0 * $ln(real'(mantissa));
  int  value;
  if (mantissa == 0) return 0;
  value = ($rtoi($floor(table_e + 0.5)) - $rtoi($floor(table_m + 0.5)) + 4) / 8;
  return value < 0 ? 0 : (value > 255 ? 255 : value);
endfunction

task automatic check_euclidean_store(int g);
  logic [31:0] weight = 32'h58;
  for (int c = 0; c < NUM_CTX; c++) begin
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c)), 32'h0);
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 4)), 32'h0);
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 8)), euclid_add(8, 5));
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 12)), weight);
  end
  for (int b = 0; b < NUM_BRANCH; b++) begin
    int value = (b[4] ? target[g][0] : -target[g][0]) + (b[3] ? target[g][1] : -target[g][1])
        + (b[2] ? target[g][2] : -target[g][2]);
    apb_read_check(track_addr(g, R_DET_TB_BASE + 12'(4 * b)), value & 32'h3FF);
  end
endtask

// Odd contexts of a running track get an additive term of 6, which moves
// its branch metrics but not its decisions. The stage registers already
// hold the Euclidean-equivalent predictor and weight.
task automatic bias_odd_contexts(int g, int add = 6);
  for (int c = 1; c < NUM_CTX; c += 2) begin
    int branch_t[2];
    for (int d = 0; d < 2; d++) begin
      int b = 2 * c + d;
      branch_t[d] = (b[4] ? target[g][0] : -target[g][0]) + (b[3] ? target[g][1] : -target[g][1])
          + (b[2] ? target[g][2] : -target[g][2]);
    end
    apb_write(track_addr(g, R_DET_STAGE_ADD), add);
    apb_write(track_addr(g, R_DET_STAGE_TB0), branch_t[0] & 32'h3FF);
    apb_write(track_addr(g, R_DET_STAGE_TB1), branch_t[1] & 32'h3FF);
    apb_write(track_addr(g, R_DET_COMMIT), c);
  end
  apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * 3 + 8)), add);
endtask

// Branch constants from a target whose T1 and T2 are off by the given
// amounts, so that the detector is mismatched to the channel
task automatic load_skewed_store(int g, int d1, int d2);
  for (int c = 0; c < NUM_CTX; c++) begin
    int branch_t[2];
    for (int d = 0; d < 2; d++) begin
      int b = 2 * c + d;
      branch_t[d] = (b[4] ? target[g][0] : -target[g][0])
          + (b[3] ? target[g][1] + d1 : -target[g][1] - d1)
          + (b[2] ? target[g][2] + d2 : -target[g][2] - d2);
    end
    apb_write(track_addr(g, R_DET_STAGE_TB0), branch_t[0] & 32'h3FF);
    apb_write(track_addr(g, R_DET_STAGE_TB1), branch_t[1] & 32'h3FF);
    apb_write(track_addr(g, R_DET_COMMIT), c);
  end
endtask

// CTX_RESET of track 1 in row 2 of a run in which its odd contexts carry a
// bias. The store reads back Euclidean-equivalent, the track's rows stay
// intact, and the lane-mates' decisions and segments equal those of the
// same run without the reset.
task automatic test_ctx_reset();
  int                 g = 1;
  int unsigned        reference_decisions[NT][$];
  bit          [63:0] reference_data     [NT][$];
  bit          [31:0] reference_user     [NT][$];
  for (int run = 0; run < 2; run++) begin
    if (run > 0) begin
      apply_reset(6);
      sb.restart_stream();
    end
    clear_plan();
    for (int t = 0; t < NT; t++) sectors_done[t] = 0;
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = 65.0;
      codewords[t] = 6;
      start_reg[t] = (t * 3119) % 65536;
      euclid[t] = (t != g);
    end
    start_phase();
    bias_odd_contexts(g);
    if (run == 1) begin
      logic [31:0] ctrl = run_ctrl(g);
      wait_until(codeword_cycle(g, 2, 10));
      ctrl[F_CTRL_CTX_RESET] = 1'b1;
      apb_write(track_addr(g, R_TRK_CTRL), ctrl);
      apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * 3 + 8)), euclid_add(8, 5));
      check_euclidean_store(g);
      apb_read_check(track_addr(g, R_TRK_CTRL), run_ctrl(g));
    end
    finish_phase();
    check(sb.bit_errors == 0, $sformatf("run %0d: %0d bit errors", run, sb.bit_errors));

    for (int t = 0; t < NT; t++) begin
      bit [63:0] data[$];
      bit [31:0] user[$];
      int keep;
      if (t == g) continue;
      sb.track_segments(t, data, user);
      keep = first_cell[t] + sector[t].position(codewords[t] - 1, 64) + det_delay[t];
      while (decision_log[t].size() > keep) void'(decision_log[t].pop_back());
      if (run == 0) begin
        reference_decisions[t] = decision_log[t];
        reference_data[t] = data;
        reference_user[t] = user;
      end else begin
        int first = first_difference(decision_log[t], reference_decisions[t]);
        check(first < 0, $sformatf(
              "track %0d: decisions differ from decision %0d on after the context reset of track %0d",
              t,
              first,
              g
              ));
        check(data == reference_data[t] && user == reference_user[t], $sformatf(
              "track %0d: segments differ after the context reset of track %0d", t, g));
      end
    end
  end
endtask

// Track 3 starts 40 bits behind its lane-mates with a skew limit of 8, so
// it lags in every row. Each row it misses goes out as TIMEOUT, and its own
// segment, which arrives later, is dropped and counted as LATE_DROP.
task automatic test_late_drop();
  int g = 3;
  check(NT >= 4, "the late-drop test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 5;
    start_reg[t] = (t * 1237) % 65536;
  end
  skew_bits[g] = 40;
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h8);
  start_phase();
  sb.allow_unsync(g, 0, codewords[g] - 1);
  finish_phase();
  check(sb.timeouts > 0, "no segment of the lagging track timed out");
  apb_read_check(count_addr(g, EVT_LATE_DROP), sb.timeouts);
  for (int t = 0; t < NT; t++) begin
    if (t != g) apb_read_check(count_addr(t, EVT_LATE_DROP), 32'h0);
    apb_read_check(count_addr(t, EVT_OVERFLOW), 32'h0);
  end
  check_irq_per_event(g);
  apb_write(global_addr(R_GLB_OUT_CFG), 32'h40);
endtask

localparam int PppEnable = 16;

// Noisy tracks at 80 Mb/s with the post-processor on and a list of the
// dominant events: single errors, tribits on both sign patterns and a
// five-bit alternating event. The model checks every corrected bit and
// reliability. Here each corrected codeword must have even parity, and the
// counters must equal the segments seen with PARITY = 1 and 2. The first
// sector runs the Euclidean detector, whose errors the post-processor is
// there to correct. The second runs a detector whose branch constants come
// from a wrong target, which makes errors that the post-processor's metric
// sees as gains, and the third repeats it with the threshold at its top.
task automatic test_ppp_correct();
  logic [31:0] events[NUM_PPP_EVENTS] = '{
      32'h1_01_01,
      32'h1_00_01,
      32'h1_05_07,
      32'h1_02_07,
      32'h1_07_07,
      32'h1_00_07,
      32'h1_15_1F,
      32'h1_0A_1F
  };
  int thresholds[3] = '{4, 4, 255};
  int total;
  foreach (events[i]) apb_write(global_addr(R_GLB_PPP_EVENT_BASE + 12'(4 * i)), events[i]);
  foreach (thresholds[round]) begin
    apb_write(global_addr(R_GLB_PPP_CFG), (1 << PppEnable) | (3 << 8) | thresholds[round]);
    clear_plan();
    sb.count_bit_errors = 1'b1;
    sb.corrections_ok   = 1'b1;
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = 80.0;
      codewords[t] = 12;
      euclid[t] = round == 0;
      start_reg[t] = (t * 6151 + round * 77) % 65536;
      for (int e = 0; e < EVT_W; e++) apb_write(count_addr(t, e), 32'h0);
      // status bits of the sector before would stand against zero counts
      apb_write(track_addr(t, R_TRK_IRQ_STATUS), 32'hFFFF);
    end
    start_phase();
    for (int t = 0; t < NT; t++) chan[t].noise = (round == 0) ? 10.0 : 3.0;
    // the mismatch starts after the sync marks, which it would hide
    if (round > 0) begin
      wait_until(codeword_cycle(0, 0, 8));
      for (int t = 0; t < NT; t++) load_skewed_store(t, -12, 8);
    end
    finish_phase();
    total = 0;
    for (int t = 0; t < NT; t++) begin
      int fixed = sb.corrected.exists(t) ? sb.corrected[t] : 0;
      int left = sb.failed.exists(t) ? sb.failed[t] : 0;
      total += fixed;
      apb_read_check(count_addr(t, EVT_CORRECTED), fixed);
      apb_read_check(count_addr(t, EVT_PARITY_FAIL), fixed + left);
    end
    if (round < 2) begin
      int failing = total;
      for (int t = 0; t < NT; t++) failing += sb.failed.exists(t) ? sb.failed[t] : 0;
      check(failing > 0, $sformatf("sector %0d: no failing codeword to correct", round));
      check(total > 0, $sformatf("sector %0d: no codeword corrected at the low threshold", round));
    end
    if (round == 1) for (int t = 0; t < NT; t++) check_irq_per_event(t);
    $display("post-processor, threshold %0d: %0d corrected, %0d bit errors so far",
             thresholds[round], total, sb.bit_errors);
  end
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
endtask

// The post-processor's enable set and cleared while no track is in a
// sector, which its chapter allows, with its fields read back
task automatic test_ppp_toggle();
  apb_write(global_addr(R_GLB_PPP_CFG), (1 << PppEnable) | 32'h0312);
  apb_read_check(global_addr(R_GLB_PPP_CFG), (1 << PppEnable) | 32'h0312);
  idle(40);
  apb_write(global_addr(R_GLB_PPP_CFG), 32'h0);
  apb_read_check(global_addr(R_GLB_PPP_CFG), 32'h0);
  idle(40);
endtask

// The front-end and timing events on one lane: a forced slip on track 0, an
// asperity on track 1, a dropout on track 2 and a frame marker that arrives
// one slot late on every track. Each count is checked, and each status bit
// raises irq on its own enable. The model comparison checks every segment.
task automatic test_irq_events();
  int dip;
  int slip = 0;
  int asperity = 1;
  int faded = 2;
  check(NT >= 4, "the event test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 78.0;
    codewords[t] = 8;
    resync_every[t] = 2;
    dc_loop[t] = 1'b1;
    start_reg[t] = (t * 3989) % 65536;
  end
  dropout_count[faded] = 64;
  start_phase();
  for (int t = 0; t < NT; t++) sb.expect_lenient(t);
  chan[asperity].add_asperity(real'(frame_at_bit(asperity, 1, 20)), 70.0, 120.0);
  dip = frame_at_bit(faded, 2, 8);
  chan[faded].add_dropout(real'(dip), 220.0, 0.97);
  wait_until(cycle_at_frame(bit_time(slip, 3, 20)));
  force_slip(slip);
  wait_until(cycle_at_frame(bit_time(slip, 5, 32)));
  shift_from   = cycle + 10;
  shift_cycles = 1;
  finish_phase();
  apb_read_check(count_addr(slip, EVT_SLIP), 32'h1);
  apb_read_check(count_addr(asperity, EVT_TA), 32'h1);
  apb_read_check(count_addr(faded, EVT_DROPOUT), 32'h1);
  for (int t = 0; t < NT; t++) begin
    apb_read_check(count_addr(t, EVT_FRAME_ERR), 32'h1);
    check_irq_per_event(t);
  end
endtask

// Tracks 0, 1 and 3 read an eight-row sector. Track 2 is enabled while
// they are in row 3 and reads a sector of three rows, which must all be sent
// intact and none dropped as late. Its rows go out on a row base of its own,
// which the scoreboard takes from its first segment.
task automatic test_late_start();
  int g = 2;
  longint limit;
  check(NT >= 4, "the late-start test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = (t == g) ? RoleOff : RoleData;
    rate[t] = 50.0;
    codewords[t] = 8;
    start_reg[t] = (t * 5113) % 65536;
  end
  start_phase();
  wait_until(codeword_cycle(0, 3, 0));

  role[g] = RoleData;
  codewords[g] = 3;
  configure_track(g);
  enable_track(g);
  apb_read_check(track_addr(g, R_TRK_CTRL), 32'h1, 32'h1);
  place_sector(g, FirstCell);
  sb.rebased[g] = 1'b1;
  limit = cycle + 400;
  while (!run_seen[g] && cycle < limit) @(posedge clk);
  check(run_seen[g], $sformatf("track %0d sends no front-end word after it was enabled", g));
  limit = decision_cycle(g, first_cell[g] + sector[g].bits.size()) + 4000;
  if (limit > deadline) deadline = limit;
  finish_phase();
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  apb_read_check(count_addr(g, EVT_LATE_DROP), 32'h0);
  apb_read_check(count_addr(g, EVT_SYNC_FOUND), 32'h1);
endtask

// No track has a found position: every sync mark is corrupted and each
// track flywheels from the end of its sync window. Track 3's decisions then
// stop for 4,000 cycles (a positive phase step in every register transfer
// holds its strobes off). The rows of the other tracks must still go out,
// all of them and without OVERFLOW.
task automatic test_stall_unsync();
  int g = 3;
  longint stop;
  check(NT >= 4, "the stall test needs four tracks");
  if (NT < 4) return;
  clear_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 8;
    window_auto[t] = 1'b1;
    corrupt_sync[t] = 1'b1;
    start_reg[t] = (t * 2903) % 65536;
  end
  start_phase();
  for (int t = 0; t < NT; t++) sb.expect_unsync(t, 0, codewords[t] - 1);
  sb.expect_lenient(g);
  wait_until(codeword_cycle(g, 1, 10));
  stop = cycle + 4000;
  while (cycle < stop) apb_write(track_addr(g, R_TRK_PHASE_STEP), 32'h7FFF);
  deadline += 4000;
  finish_phase();
  check(sb.overflow_rows == 0, $sformatf("%0d rows flagged OVERFLOW", sb.overflow_rows));
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
  for (int t = 0; t < NT; t++) apb_read_check(count_addr(t, EVT_SYNC_MISS), 32'h1);
endtask

// A constant input far above full scale saturates every sample of track 0,
// one SAT event a frame, until the 8-bit counter stops at its maximum. It
// stays there, a write clears it, and it counts again.
task automatic test_count_saturate();
  int g = 0;
  int full = (1 << TRK_CNT_W) - 1;
  logic [31:0] count;
  clear_plan();
  chan[g].dc = 1000.0;
  apb_write(track_addr(g, R_TRK_CTRL), 32'h1);
  enabled_now[g] = 1'b1;
  idle(4 * 100);
  apb_read(count_addr(g, EVT_SAT), count);
  check(count > 50 && count < full, $sformatf("SAT count %0d after 100 frames", count));
  idle(4 * (full + 64));
  apb_read_check(count_addr(g, EVT_SAT), full);
  idle(4 * 1000);
  apb_read_check(count_addr(g, EVT_SAT), full);
  apb_read_check(track_addr(g, R_TRK_IRQ_STATUS), 32'h1, 32'h1);
  apb_write(count_addr(g, EVT_SAT), 32'h0);
  idle(4 * 100);
  apb_read(count_addr(g, EVT_SAT), count);
  check(count > 50 && count <= 110, $sformatf("SAT count %0d 100 frames after the clear", count));
  apb_write(track_addr(g, R_TRK_CTRL), 32'h0);
  enabled_now[g] = 1'b0;
  chan[g].dc = 0.0;
  check_irq_per_event(g);
endtask

// Write path. The writer uses the read tests' layout: a 64-bit preamble,
// the sync mark, the training burst, the codewords with resync marks and a
// 160-bit postamble.
localparam int WritePreLen = 16;
localparam int WritePostLen = 40;

logic [11:0] precomp_table[NT];
int write_bytes[NT];
int write_gap_cell[NT];
int write_gap_len[NT];
byte unsigned write_data[NT][$];
rft_tb_sector write_expect[NT];

function automatic logic [31:0] wr_cfg_value(int g);
  return {2'b0, 6'(WritePostLen), 8'(WritePreLen), 4'h0, precomp_table[g]};
endfunction

// Precompensation code of cell n from the NRZ bits, written here from the
// interface table independently of the model
function automatic bit [2:0] precomp_of(bit bits[$], int n, logic [11:0] table_bits);
  bit x_before2 = (n >= 2) ? bits[n-2] : 1'b0;
  bit x_before = (n >= 1) ? bits[n-1] : 1'b0;
  bit x_now = bits[n];
  bit x_after = (n + 1 < bits.size()) ? bits[n+1] : bits[n];
  int entry;
  if (x_now == x_before) return 3'd0;
  entry = 2 * int'(x_before ^ x_before2) + int'(x_after ^ x_now);
  return table_bits[3*entry+:3];
endfunction

function automatic void random_bytes(int g, int count, rft_tb_rng rng);
  write_data[g].delete();
  for (int i = 0; i < count; i++) write_data[g].push_back(byte'(rng.below(256)));
endfunction

// The sector that the writer must put out for a track's bytes
function automatic void expect_written(int g);
  rft_tb_rng unused = new(1);
  write_expect[g] = new();
  write_expect[g].preamble_len = 4 * WritePreLen;
  write_expect[g].postamble_len = 4 * WritePostLen;
  write_expect[g].codewords = codewords[g];
  write_expect[g].train_len = train_len[g];
  write_expect[g].resync_every = resync_every[g];
  write_expect[g].resync_pattern = ResyncPattern;
  write_expect[g].resync_len = ResyncLen;
  write_expect[g].give_stream(write_data[g]);
  write_expect[g].build(unused);
endfunction

// Layout and read-side registers of every planned track, then the write
// registers, the bytes and WRITE_EN. Returns when every writer has dropped
// its gate or the time is up.
task automatic write_phase(int pause_permille);
  rft_tb_rng pick = new(64'(seed) * 131 + 5);
  longint    limit = cycle;
  write_pause_permille = pause_permille;
  for (int g = 0; g < NT; g++) begin
    if (role[g] != RoleData) continue;
    configure_track(g);
    precomp_table[g] = 12'(pick.below(4096));
    apb_write(track_addr(g, R_WR_CFG), wr_cfg_value(g));
    apb_write(track_addr(g, R_WR_PERIOD), period_reg[g]);
    random_bytes(g, (write_bytes[g] > 0) ? write_bytes[g] : (63 * codewords[g] + 7) / 8, pick);
    write_load(g, write_data[g]);
    expect_written(g);
    wb_clear(g);
  end
  for (int g = 0; g < NT; g++) begin
    longint done;
    if (role[g] != RoleData) continue;
    write_enable(g, 1'b1, 1'b0, run_ctrl(g) & ~32'h1);
    if (write_gap_len[g] > 0) begin
      write_gap_from[g] = cycle + longint'(4.0 * real'(write_gap_cell[g]) * real'(period_reg[g])
                                           / 2097152.0);
      write_gap_to[g] = write_gap_from[g] + write_gap_len[g];
    end
    done = cycle + 4 * longint'(real'(write_expect[g].bits.size() + 4) * real'(period_reg[g])
                                / 2097152.0) + 400;
    if (done > limit) limit = done;
  end
  while (!writes_done() && cycle < limit) @(posedge clk);
  check(writes_done(), $sformatf("writer gates still high or never raised at cycle %0d", cycle));
  write_pause_permille = 0;
endtask

function automatic bit writes_done();
  for (int g = 0; g < NT; g++) if (role[g] == RoleData && wb_gate_falls[g] == 0) return 1'b0;
  return 1'b1;
endfunction

function automatic void clear_write_plan();
  for (int g = 0; g < NT; g++) begin
    write_bytes[g] = 0;
    write_gap_cell[g] = 0;
    write_gap_len[g] = 0;
  end
endfunction

// The captured sector of a track against the expected one
function automatic void check_written(int g);
  int mismatches = 0;
  bit [3:0] entries;
  int first = -1;
  check(wb_bits[g].size() == write_expect[g].bits.size(), $sformatf(
        "track %0d: %0d cells written, expected %0d",
        g,
        wb_bits[g].size(),
        write_expect[g].bits.size()
        ));
  foreach (wb_bits[g][i]) begin
    if (i >= write_expect[g].bits.size()) break;
    if (wb_bits[g][i] != write_expect[g].bits[i]) begin
      mismatches++;
      if (first < 0) first = i;
    end
  end
  check(mismatches == 0, $sformatf(
        "track %0d: %0d written cells differ from the sector, the first at cell %0d",
        g,
        mismatches,
        first
        ));
  mismatches = 0;
  entries = 0;
  foreach (wb_bits[g][i]) begin
    bit x1 = (i >= 1) ? wb_bits[g][i-1] : 1'b0;
    bit x2 = (i >= 2) ? wb_bits[g][i-2] : 1'b0;
    bit x3 = (i + 1 < wb_bits[g].size()) ? wb_bits[g][i+1] : wb_bits[g][i];
    if (wb_bits[g][i] != x1) entries[2*int'(x1^x2)+int'(x3^wb_bits[g][i])] = 1'b1;
  end
  check(entries == 4'hF, $sformatf("track %0d: precompensation entries %b used", g, entries));
  foreach (wb_codes[g][i]) begin
    if (wb_codes[g][i] != precomp_of(wb_bits[g], i, precomp_table[g])) mismatches++;
  end
  check(mismatches == 0, $sformatf("track %0d: %0d precompensation codes wrong", g, mismatches));
  check(wb_gate_rises[g] == 1 && wb_gate_falls[g] == 1, $sformatf(
        "track %0d: gate rose %0d and fell %0d times", g, wb_gate_rises[g], wb_gate_falls[g]));
  check(write_sent[g] == write_data[g].size(), $sformatf(
        "track %0d: %0d of %0d bytes taken", g, write_sent[g], write_data[g].size()));
  for (int i = 1; i < wb_cycles[g].size(); i++)
  check(wb_cycles[g][i] - wb_cycles[g][i-1] >= FRAME_LEN, $sformatf(
        "track %0d: two strobes within one frame at cycle %0d", g, wb_cycles[g][i]));
endfunction

// Read back what the writers put on the bus. Each track's captured cells go
// into its media model, and the scoreboard expects the payload of the bytes.
task automatic read_written_phase();
  longint limit;
  sb.new_phase();
  for (int g = 0; g < NT; g++) begin
    if (role[g] != RoleData) continue;
    apb_write(track_addr(g, R_TRK_CTRL), run_ctrl(g) & ~32'h1);
    write_en_now[g] = 1'b0;
    write_en_before[g] = 1'b0;
    enable_track(g);
    first_cell[g] = FirstCell + skew_bits[g];
    sector[g] = write_expect[g];
    chan[g].start_grid(run_frame[g],
                       real'(run_frame[g]) + 1.0 + real'(start_reg[g]) / 65536.0
                       + (real'(first_cell[g]) - phase[g]) * chan[g].bit_period,
                       64'(seed) * 7 + 64'(g) * 104729);
    foreach (wb_bits[g][i]) chan[g].push_bit(wb_bits[g][i]);
    sb.expect_sector(g, write_expect[g].words);
  end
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
    done = decision_cycle(g, first_cell[g] + wb_bits[g].size());
    if (done > deadline) deadline = done;
  end
  deadline += 4000;
endtask

// Four tracks at four rates write a sector each, and the read path reads the
// written cells back through the media model
task automatic test_write_loopback();
  real rates[2] = '{35.0, 80.0};
  write_init();
  foreach (rates[i]) begin
    clear_plan();
    clear_write_plan();
    for (int t = 0; t < NT; t++) begin
      role[t] = RoleData;
      rate[t] = rates[i];
      codewords[t] = 4;
      // layouts that differ by at most 32 bits, half the skew limit
      resync_every[t] = (t % 2 == 1) ? 2 : 0;
      train_len[t] = (t % 4 >= 2) ? 16 : 0;
      start_reg[t] = (t * 4801 + i * 999) % 65536;
    end
    write_phase(0);
    for (int t = 0; t < NT; t++) check_written(t);
    read_written_phase();
    finish_phase();
  end
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
  for (int t = 0; t < NT; t++) apb_read_check(count_addr(t, EVT_UNDERRUN), 32'h0);
endtask

// Codeword parity and the fixed fields of a written sector whose payload is
// not known in advance
function automatic void check_written_layout(int g);
  check(wb_bits[g].size() == write_expect[g].bits.size(), $sformatf(
        "track %0d: %0d cells written, expected %0d",
        g,
        wb_bits[g].size(),
        write_expect[g].bits.size()
        ));
  if (wb_bits[g].size() != write_expect[g].bits.size()) return;
  for (int r = 0; r < write_expect[g].codewords; r++) begin
    bit parity = 0;
    for (int i = 0; i < 64; i++) parity ^= wb_bits[g][write_expect[g].position(r, i)];
    check(!parity, $sformatf("track %0d: written codeword %0d has odd parity", g, r));
  end
  for (int i = 0; i < write_expect[g].train_start; i++)
  check(wb_bits[g][i] == write_expect[g].bits[i], $sformatf(
        "track %0d: preamble or sync cell %0d wrong", g, i));
endfunction

// Track 0's source stops in the middle of codeword 1, and track 1 sends
// TLAST two bits into codeword 2. Track 0 pads one codeword, track 1 pads
// codeword 2 and every one after it.
task automatic test_write_underrun();
  int stall = 0;
  int short = 1;
  write_init();
  clear_plan();
  clear_write_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = (t < 2) ? RoleData : RoleOff;
    rate[t] = 50.0;
    codewords[t] = 5;
    start_reg[t] = (t * 911) % 65536;
  end
  // The stall starts at bit 10 of codeword 1 and lasts about 30 bits. The
  // two-byte buffer runs dry some 16 bits later, and the stream is back well
  // before codeword 2.
  write_gap_cell[stall] = 64 + 32 + 64 + 10;
  write_gap_len[stall] = 200;
  // track 1's stream ends with TLAST after 128 stream bits, two bits into
  // codeword 2
  write_bytes[short] = 16;
  write_phase(0);
  check_written_layout(stall);
  check_written_layout(short);
  apb_read_check(count_addr(stall, EVT_UNDERRUN), 32'h1);
  apb_read_check(count_addr(short, EVT_UNDERRUN), codewords[short] - 2);
  check_irq_per_event(stall);
  check_irq_per_event(short);
endtask

// Misplaced TLAST. Track 0 sends its sector's bytes without TLAST, track 1
// sends one byte more with TLAST on it, and track 2 is sent as it should be.
// Tracks 0 and 1 count UNDERRUN once and write their sector in full.
task automatic test_write_tlast();
  int missing = 0;
  int late = 1;
  int clean = 2;
  write_init();
  clear_plan();
  clear_write_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = (t < 3) ? RoleData : RoleOff;
    rate[t] = 50.0;
    codewords[t] = 4;
    start_reg[t] = (t * 2711) % 65536;
  end
  write_no_tlast[missing] = 1'b1;
  write_bytes[late] = (63 * codewords[late] + 7) / 8 + 1;
  write_phase(0);
  check_written(missing);
  check_written_layout(late);
  check_written(clean);
  apb_read_check(count_addr(missing, EVT_UNDERRUN), 32'h1);
  apb_read_check(count_addr(late, EVT_UNDERRUN), 32'h1);
  apb_read_check(count_addr(clean, EVT_UNDERRUN), 32'h0);
  check_irq_per_event(missing);
endtask

// Backpressure and resets on the write streams: sources that pause at random,
// a block reset in the middle of the writes with a stream offer and a
// register access in the first cycle after it, WRITE_EN cleared in the middle
// of a sector, and a SECTOR_ARM that restarts a sector
task automatic test_write_reset();
  int sent_before;
  longint quiet_until;
  write_init();
  clear_plan();
  clear_write_plan();
  for (int t = 0; t < NT; t++) begin
    role[t] = RoleData;
    rate[t] = 50.0;
    codewords[t] = 3;
    start_reg[t] = (t * 1733) % 65536;
  end

  // a clean sector under a paused source, with every byte taken
  write_phase(300);
  for (int t = 0; t < NT; t++) check_written(t);

  // block reset while every track writes
  for (int t = 0; t < NT; t++) begin
    write_load(t, write_data[t]);
    write_enable(t, 1'b0);
    write_enable(t, 1'b1);
    wb_clear(t);
  end
  idle(600);
  check(wb_bits[0].size() > 0, "no cell written before the block reset");
  #(DriveDelay);
  assert_reset();
  repeat (4) @(posedge clk);
  #(ClockPeriod * 0.2);
  release_reset();
  for (int t = 0; t < NT; t++) begin
    write_en_now[t] = 1'b0;
    write_en_before[t] = 1'b0;
    write_en_from[t] = 0;
    wb_clear(t);
  end
  sent_before = 0;
  for (int t = 0; t < NT; t++) sent_before += write_sent[t];
  // first cycle out of reset: a register access, with every source offering
  apb_read_check(global_addr(R_GLB_ID), RDC_ID_VALUE);
  apb_read_check(track_addr(0, R_WR_CFG), 32'h0, 32'hFFF);
  idle(400);
  for (int t = 0; t < NT; t++) begin
    sent_before -= write_sent[t];
    check(wb_bits[t].size() == 0 && wb_gate_rises[t] == 0, $sformatf(
          "track %0d: writer active after the block reset", t));
  end
  check(sent_before == 0, "a write byte was taken after the block reset with WRITE_EN low");

  // WRITE_EN cleared in mid-sector: TREADY low from S + 2 (checked in every
  // cycle), the gate falls within a frame, and a new sector comes out whole
  write_phase_start_only(0);
  idle(1500);
  quiet_until = cycle;
  write_enable(0, 1'b0);
  apb_read_check(track_addr(0, R_TRK_CTRL), 32'h0, 32'h10);
  idle(8);
  check(wb_gate_falls[0] == 1 && !wb_gate[0], "track 0: gate still high after WRITE_EN fell");
  idle(200);
  check(wb_gate_rises[0] == 1, "track 0: gate rose again with WRITE_EN low");
  for (int t = 0; t < NT; t++) if (t != 0) write_enable(t, 1'b0);
  write_phase(200);
  for (int t = 0; t < NT; t++) check_written(t);

  // SECTOR_ARM in mid-sector on track 1: the gate falls at the new start and
  // rises with its first cell, and the new sector is laid out right
  write_phase_start_only(1);
  idle(1200);
  write_load(1, write_data[1]);
  apb_write(track_addr(1, R_TRK_CTRL), (run_ctrl(1
            ) & ~32'h1) | (1 << F_CTRL_WRITE_EN) | (1 << F_CTRL_SECTOR_ARM));
  wb_bits[1].delete();
  wb_codes[1].delete();
  wb_cycles[1].delete();
  while (wb_gate_falls[1] < 2 && cycle < quiet_until + 40000) @(posedge clk);
  check(wb_gate_rises[1] == 2 && wb_gate_falls[1] == 2, $sformatf(
        "track 1: gate rose %0d and fell %0d times across the sector arm",
        wb_gate_rises[1],
        wb_gate_falls[1]
        ));
  check_written_layout(1);
endtask

// Loads fresh bytes and starts a sector on one track without waiting. A
// sector that ended normally leaves WRITE_EN set, so it is cleared first.
task automatic write_phase_start_only(int g);
  rft_tb_rng pick = new(64'(seed) * 977 + cycle);
  random_bytes(g, (63 * codewords[g] + 7) / 8, pick);
  write_load(g, write_data[g]);
  expect_written(g);
  wb_clear(g);
  if (write_en_now[g]) write_enable(g, 1'b0, 1'b0, run_ctrl(g) & ~32'h1);
  write_enable(g, 1'b1, 1'b0, run_ctrl(g) & ~32'h1);
endtask

// Overflow with one leading track. The stream is stalled from the start, so
// row 0 holds track 0's segment in the return FIFO, and track 0, which runs
// 60 bits ahead of the others, fills its ring first. Its full ring has no
// unread segment, so the scheduler must discard the next row for it alone,
// before the other rings are full. Rows are whole, cut after a prefix of the
// tracks or discarded, and the OVERFLOW counters add up to the global count.
task automatic test_overflow_lead();
  int     discarded = 0;
  int     cut = 0;
  int     events = 0;
  int     fast_events = 0;
  bit     flag_due = 1'b0;
  longint stall;
  clear_plan();
  for (int g = 0; g < NT; g++) begin
    role[g] = RoleData;
    rate[g] = 80.0;
    codewords[g] = 16;
    skew_bits[g] = (g == 0) ? 0 : 60;
  end
  ready_mode = ReadyPeriodic;
  ready_period = 1 << 30;
  ready_low_cycles = 1 << 30;
  start_phase();
  sb.overflow_ok = 1'b1;
  sb.missing_ok = 1'b1;
  stall = decision_cycle(0, first_cell[0] + sector[0].position(8, 63));
  wait_until(stall);
  check(m_axis_tvalid, "no row waits on the stalled stream");
  ready_mode = ReadyAlways;
  while (!last_rows_sent() && cycle < deadline) @(posedge clk);
  check(last_rows_sent(), $sformatf("last rows not sent by cycle %0d", cycle));
  idle(600);
  sb.finish_phase();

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
  check(discarded > 0, "no row was discarded for the fast track's full ring");

  for (int g = 0; g < NT; g++) begin
    logic [31:0] count;
    apb_read(count_addr(g, EVT_OVERFLOW), count);
    events += int'(count);
    if (g == 0) fast_events = int'(count);
  end
  check(fast_events > 0, "the fast track raised no OVERFLOW");
  check(events == discarded + cut, $sformatf(
        "%0d OVERFLOW events for %0d discarded and %0d cut rows", events, discarded, cut));
  apb_read_check(global_addr(R_GLB_OVERFLOW_COUNT), discarded + cut);
endtask

// Track 1 misses its sync mark and flywheels 85 to 140 bits ahead of its
// data, which lies within 16 bits of track 0's, so its row 0 is complete
// before track 0 finds its mark. Track 0 must still send every row, with SYNC
// and without LATE_DROP, whatever rows track 1 has started alone. One phase
// per offset.
task automatic test_flywheel_ahead();
  int early [4] = '{85, 100, 125, 140};
  int g = 1;
  check(NT >= 2, "the flywheel test needs two tracks");
  if (NT < 2) return;
  foreach (early[i]) begin
    clear_plan();
    for (int t = 0; t < 2; t++) begin
      role[t] = RoleData;
      rate[t] = 50.0;
      codewords[t] = 8;
      start_reg[t] = (t * 7411 + i * 1999) % 65536;
    end
    // both sectors start 60 bits late, so that the shortest window is long
    skew_bits[0] = 60 + (5 * i) % 17;
    skew_bits[g] = 136 - skew_bits[0];
    window_auto[g] = 1'b1;
    window_early[g] = early[i];
    corrupt_sync[g] = 1'b1;
    start_phase();
    sb.expect_unsync(g, 0, codewords[g] - 1);
    sb.rebased[0] = 1'b1;
    finish_phase();
    check(sb.timeouts == 0, $sformatf(
          "flywheel %0d bits ahead: %0d segments timed out", early[i], sb.timeouts));
    apb_read_check(count_addr(0, EVT_LATE_DROP), 32'h0);
    apb_read_check(count_addr(0, EVT_SYNC_FOUND), i + 1);
    apb_read_check(count_addr(g, EVT_SYNC_MISS), i + 1);
  end
  check(sb.bit_errors == 0, $sformatf("%0d bit errors", sb.bit_errors));
endtask
