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
// raise irq exactly when it is set. Every other enable is low.
task automatic check_irq_per_event(int g);
  logic [31:0] status;
  logic [31:0] count;
  apb_read(track_addr(g, R_TRK_IRQ_STATUS), status);
  for (int e = 0; e < EVT_W; e++) begin
    apb_read(count_addr(g, e), count);
    check(status[e] == (count != 0), $sformatf(
          "track %0d event %0d: status %0d with count %0d", g, e, status[e], count));
    apb_write(track_addr(g, R_TRK_IRQ_ENABLE), 32'(1) << e);
    idle(4);
    check(irq == status[e], $sformatf(
          "track %0d event %0d: irq %0d with status %0d enabled", g, e, irq, status[e]));
  end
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
task automatic check_euclidean_store(int g);
  logic [31:0] weight = 32'h58;
  for (int c = 0; c < NUM_CTX; c++) begin
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c)), 32'h0);
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 4)), 32'h0);
    apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * c + 8)), 32'h0);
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
task automatic bias_odd_contexts(int g);
  for (int c = 1; c < NUM_CTX; c += 2) begin
    int branch_t[2];
    for (int d = 0; d < 2; d++) begin
      int b = 2 * c + d;
      branch_t[d] = (b[4] ? target[g][0] : -target[g][0]) + (b[3] ? target[g][1] : -target[g][1])
          + (b[2] ? target[g][2] : -target[g][2]);
    end
    apb_write(track_addr(g, R_DET_STAGE_ADD), 32'h6);
    apb_write(track_addr(g, R_DET_STAGE_TB0), branch_t[0] & 32'h3FF);
    apb_write(track_addr(g, R_DET_STAGE_TB1), branch_t[1] & 32'h3FF);
    apb_write(track_addr(g, R_DET_COMMIT), c);
  end
  apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * 3 + 8)), 32'h6);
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
      apb_read_check(track_addr(g, R_DET_CTX_BASE + 12'(16 * 3 + 8)), 32'h0);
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

// A constant input far above full scale saturates every sample of track 0,
// one SAT event a frame, until the counter has stopped at 0xFFFF. A write
// clears it and it counts again.
task automatic test_count_saturate();
  int g = 0;
  int frames = 65536 + 256;
  logic [31:0] count;
  clear_plan();
  chan[g].dc = 1000.0;
  apb_write(track_addr(g, R_TRK_CTRL), 32'h1);
  enabled_now[g] = 1'b1;
  idle(4 * 2000);
  apb_read(count_addr(g, EVT_SAT), count);
  check(count > 1000 && count < 32'hFFFF, $sformatf("SAT count %0d after 2000 frames", count));
  idle(4 * frames);
  apb_read_check(count_addr(g, EVT_SAT), 32'hFFFF);
  idle(4 * 1000);
  apb_read_check(count_addr(g, EVT_SAT), 32'hFFFF);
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
