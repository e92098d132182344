// Acquisition testbench: the preamble qualifier steers the timing recovery, and
// both are checked every cycle against the closed-loop model of the case folder
`timescale 1ns / 1ps

module tb_acq #(
    parameter int TRACKS_PER_LANE = 4
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int SLOTS = 4;
  localparam int REG_W = 32;
  localparam int PERIOD_W = 24;
  localparam int ADJ_W = 24;
  localparam int FGAIN_W = 10;
  localparam int EVT_SLIP = 4;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 37;
  localparam int EXPECT_FIELDS = 30;
  localparam real HALF_PERIOD = 1.5;

  // timing recovery ports
  logic                    clk;
  logic                    rst_n;
  logic                    agc_valid;
  logic [             1:0] agc_track;
  logic [             9:0] agc_sample;
  logic [             3:0] agc_flags;
  logic [   TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [   TPL*REG_W-1:0] lregs_bit_period;
  logic [   TPL*REG_W-1:0] lregs_start_phase;
  logic [   TPL*REG_W-1:0] lregs_itr_loop;
  logic [   TPL*REG_W-1:0] lregs_itr_slip;
  logic [   TPL*REG_W-1:0] lregs_pre_cfg;
  logic [   TPL*REG_W-1:0] lregs_pre_search;
  logic [   TPL*REG_W-1:0] agc_gain_state;
  logic [         TPL-1:0] lregs_sector_arm;
  logic                    itr_valid;
  logic [             1:0] itr_track;
  logic [             9:0] itr_sample;
  logic [             3:0] itr_flags;
  logic [            15:0] itr_event;
  logic [             1:0] itr_event_track;
  logic [TPL*PERIOD_W-1:0] itr_freq_state;

  // qualifier ports
  logic [         TPL-1:0] pqual_search;
  logic [         TPL-1:0] pqual_acq;
  logic [         TPL-1:0] pqual_lock;
  logic [         TPL-1:0] pqual_gain_load;
  logic [ TPL*FGAIN_W-1:0] pqual_gain;
  logic                    pqual_gerr_valid;
  logic [             1:0] pqual_gerr_track;
  logic [            10:0] pqual_gerr;
  logic                    pqual_terr_valid;
  logic [             1:0] pqual_terr_track;
  logic [            11:0] pqual_terr;
  logic                    pqual_terr_freeze;
  logic [         TPL-1:0] pqual_step_valid;
  logic [       ADJ_W-1:0] pqual_step;
  logic [         TPL-1:0] pqual_pre_mark;
  logic [         TPL-1:0] pqual_miss;
  logic [         TPL-1:0] pqual_tone_miss;

  rft_itr #(
      .TRACKS_PER_LANE(TPL)
  ) u_itr (
      .clk(clk),
      .rst_n(rst_n),
      .agc_valid(agc_valid),
      .agc_track(agc_track),
      .agc_sample(agc_sample),
      .agc_flags(agc_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_bit_period(lregs_bit_period),
      .lregs_start_phase(lregs_start_phase),
      .lregs_itr_loop(lregs_itr_loop),
      .lregs_itr_slip(lregs_itr_slip),
      .lregs_phase_load('0),
      .lregs_phase_step_valid('0),
      .lregs_phase_step('0),
      .tdet_valid(1'b0),
      .tdet_track(2'd0),
      .tdet_y(8'd0),
      .tdet_s(10'd0),
      .tdet_flags(4'd0),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_terr_valid(pqual_terr_valid),
      .pqual_terr_track(pqual_terr_track),
      .pqual_terr(pqual_terr),
      .pqual_terr_freeze(pqual_terr_freeze),
      .pqual_step_valid(pqual_step_valid),
      .pqual_step(pqual_step),
      .pqual_pre_mark(pqual_pre_mark),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .itr_event(itr_event),
      .itr_event_track(itr_event_track),
      .itr_freq_state(itr_freq_state)
  );

  rft_pqual #(
      .TRACKS_PER_LANE(TPL)
  ) u_pqual (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .itr_freq_state(itr_freq_state),
      .agc_gain_state(agc_gain_state),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_pre_cfg(lregs_pre_cfg),
      .lregs_pre_search(lregs_pre_search),
      .lregs_sector_arm(lregs_sector_arm),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_lock(pqual_lock),
      .pqual_gain_load(pqual_gain_load),
      .pqual_gain(pqual_gain),
      .pqual_gerr_valid(pqual_gerr_valid),
      .pqual_gerr_track(pqual_gerr_track),
      .pqual_gerr(pqual_gerr),
      .pqual_terr_valid(pqual_terr_valid),
      .pqual_terr_track(pqual_terr_track),
      .pqual_terr(pqual_terr),
      .pqual_terr_freeze(pqual_terr_freeze),
      .pqual_step_valid(pqual_step_valid),
      .pqual_step(pqual_step),
      .pqual_pre_mark(pqual_pre_mark),
      .pqual_miss(pqual_miss),
      .pqual_tone_miss(pqual_tone_miss)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // case files
  string casedir;
  int stim_fd;
  int expect_fd;
  int total_cycles;

  // results
  int cycle;
  int cycles_checked;
  int words_checked;
  int steps_checked;
  int gains_checked;
  int errors_checked;
  int marks_checked;
  int misses_checked;
  int mismatches;

  logic [31:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  task automatic drive_line();
    int fields;
    fields = 0;
    for (int i = 0; i < STIM_FIELDS; i++) fields += $fscanf(stim_fd, "%h", stim[i]);
    if (fields != STIM_FIELDS) fail($sformatf("stim.txt line %0d is not parsed", cycle + 1));
    rst_n <= ~stim[0][0];
    agc_valid <= stim[1][0];
    agc_track <= 2'(cycle % SLOTS);
    agc_sample <= stim[2][9:0];
    agc_flags <= stim[3][3:0];
    for (int t = 0; t < TPL; t++) begin
      lregs_sector_arm[t] <= stim[4][t];
      lregs_trk_ctrl[t*REG_W+:REG_W] <= stim[5+t];
      lregs_bit_period[t*REG_W+:REG_W] <= stim[9+t];
      lregs_start_phase[t*REG_W+:REG_W] <= stim[13+t];
      lregs_itr_loop[t*REG_W+:REG_W] <= stim[17+t];
      lregs_itr_slip[t*REG_W+:REG_W] <= stim[21+t];
      lregs_pre_cfg[t*REG_W+:REG_W] <= stim[25+t];
      agc_gain_state[t*REG_W+:REG_W] <= stim[29+t];
      lregs_pre_search[t*REG_W+:REG_W] <= stim[33+t];
    end
  endtask

  task automatic check_cycle();
    int fields;
    logic [31:0] e[EXPECT_FIELDS];
    logic [15:0] expect_event;
    logic bad;
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", e[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));
    if (!e[0][0]) return;
    expect_event = e[5][0] ? 16'(1) << EVT_SLIP : 16'h0;
    bad = itr_valid !== e[1][0] || itr_track !== e[2][1:0] || itr_sample !== e[3][9:0] ||
        itr_flags !== e[4][3:0] || itr_event !== expect_event;
    for (int t = 0; t < TPL; t++) begin
      if (itr_freq_state[t*PERIOD_W+:PERIOD_W] !== e[6+t][PERIOD_W-1:0]) bad = 1'b1;
      if (pqual_gain[t*FGAIN_W+:FGAIN_W] !== e[14+t][FGAIN_W-1:0]) bad = 1'b1;
    end
    if (pqual_search !== e[10][TPL-1:0] || pqual_acq !== e[11][TPL-1:0] ||
        pqual_lock !== e[12][TPL-1:0] || pqual_gain_load !== e[13][TPL-1:0])
      bad = 1'b1;
    if (pqual_gerr_valid !== e[18][0] || pqual_gerr_track !== e[19][1:0] ||
        pqual_gerr !== e[20][10:0])
      bad = 1'b1;
    if (pqual_terr_valid !== e[21][0] || pqual_terr_track !== e[22][1:0] ||
        pqual_terr !== e[23][11:0] || pqual_terr_freeze !== e[24][0])
      bad = 1'b1;
    if (pqual_step_valid !== e[25][TPL-1:0] || (e[25] != 0 && pqual_step !== e[26][ADJ_W-1:0]))
      bad = 1'b1;
    if (pqual_pre_mark !== e[27][TPL-1:0]) bad = 1'b1;
    if (pqual_miss !== e[28][TPL-1:0] || pqual_tone_miss !== e[29][TPL-1:0]) bad = 1'b1;
    cycles_checked++;
    if (e[1][0]) words_checked++;
    if (e[25] != 0) steps_checked++;
    if (e[13] != 0) gains_checked++;
    if (e[21][0]) errors_checked++;
    if (e[4][3]) marks_checked++;
    misses_checked += $countones(e[28]);
    if (bad) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display("mismatch in cycle %0d", cycle);
        $display("  itr expected valid %0d track %0d sample %h flags %h event %h", e[1][0],
                 e[2][1:0], e[3][9:0], e[4][3:0], expect_event);
        $display("  itr seen     valid %0d track %0d sample %h flags %h event %h", itr_valid,
                 itr_track, itr_sample, itr_flags, itr_event);
        $display("  levels expected %h %h %h gain load %h, seen %h %h %h %h", e[10], e[11], e[12],
                 e[13], pqual_search, pqual_acq, pqual_lock, pqual_gain_load);
        $display("  terr expected %0d %0d %h %0d, seen %0d %0d %h %0d", e[21][0], e[22][1:0],
                 e[23][11:0], e[24][0], pqual_terr_valid, pqual_terr_track, pqual_terr,
                 pqual_terr_freeze);
        $display("  gerr expected %0d %0d %h, seen %0d %0d %h", e[18][0], e[19][1:0], e[20][10:0],
                 pqual_gerr_valid, pqual_gerr_track, pqual_gerr);
        $display("  step expected %h %h, seen %h %h; mark expected %h seen %h", e[25], e[26],
                 pqual_step_valid, pqual_step, e[27], pqual_pre_mark);
        $display("  tone miss expected %h level %h, seen %h level %h", e[28], e[29], pqual_miss,
                 pqual_tone_miss);
        for (int t = 0; t < TPL; t++) begin
          $display("  track %0d period expected %h seen %h gain expected %h seen %h", t, e[6+t],
                   itr_freq_state[t*PERIOD_W+:PERIOD_W], e[14+t], pqual_gain[t*FGAIN_W+:FGAIN_W]);
        end
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    agc_valid = 1'b0;
    agc_track = '0;
    agc_sample = '0;
    agc_flags = '0;
    lregs_trk_ctrl = '0;
    lregs_bit_period = '0;
    lregs_start_phase = '0;
    lregs_itr_loop = '0;
    lregs_itr_slip = '0;
    lregs_pre_cfg = '0;
    lregs_pre_search = '0;
    agc_gain_state = '0;
    lregs_sector_arm = '0;
    cycle = 0;
    cycles_checked = 0;
    words_checked = 0;
    steps_checked = 0;
    gains_checked = 0;
    errors_checked = 0;
    marks_checked = 0;
    misses_checked = 0;
    mismatches = 0;
    open_case();

    repeat (4) @(posedge clk);
    drive_line();
    while (cycle < total_cycles) begin
      @(posedge clk);
      check_cycle();
      cycle++;
      if (cycle < total_cycles) drive_line();
    end

    if ($fscanf(stim_fd, "%h", stim[0]) == 1)
      fail("stim.txt holds more lines than config.txt says");
    if ($fscanf(expect_fd, "%h", stim[0]) == 1)
      fail("expect.txt holds more lines than config.txt says");
    $display(
        "checks: %0d cycles, %0d words, %0d steps, %0d gain loads, %0d timing errors, %0d preamble marks, %0d tone misses, %0d mismatches",
        cycles_checked, words_checked, steps_checked, gains_checked, errors_checked, marks_checked,
        misses_checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d cycles differ from the model", mismatches));
    if (steps_checked == 0 || gains_checked == 0 || errors_checked == 0 || marks_checked == 0)
      fail("the case exercised no acquisition");
    if (misses_checked == 0) fail("the case closed no tone search window");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (total_cycles > 0);
    repeat (total_cycles + WATCHDOG_MARGIN) @(posedge clk);
    fail("watchdog: the case did not finish");
  end

endmodule
