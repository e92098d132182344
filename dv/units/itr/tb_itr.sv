// Timing recovery testbench, which replays a case folder and checks every cycle
`timescale 1ns / 1ps

module tb_itr #(
    parameter int TRACKS_PER_LANE = 4
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int SLOTS = 4;
  localparam int REG_W = 32;
  localparam int STEP_W = 16;
  localparam int EVT_SLIP = 4;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 44;
  localparam int EXPECT_FIELDS = 10;
  localparam int PERIOD_W = 24;
  localparam int ADJ_W = 24;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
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
  logic [         TPL-1:0] lregs_phase_load;
  logic [         TPL-1:0] lregs_phase_step_valid;
  logic [  TPL*STEP_W-1:0] lregs_phase_step;
  logic                    itr_valid;
  logic [             1:0] itr_track;
  logic [             9:0] itr_sample;
  logic [             3:0] itr_flags;
  logic [            15:0] itr_event;
  logic [             1:0] itr_event_track;
  logic [TPL*PERIOD_W-1:0] itr_freq_state;
  logic                    tdet_valid;
  logic [             1:0] tdet_track;
  logic [             7:0] tdet_y;
  logic [             9:0] tdet_s;
  logic [             3:0] tdet_flags;
  logic [         TPL-1:0] pqual_search;
  logic [         TPL-1:0] pqual_acq;
  logic                    pqual_terr_valid;
  logic [             1:0] pqual_terr_track;
  logic [            11:0] pqual_terr;
  logic                    pqual_terr_freeze;
  logic [         TPL-1:0] pqual_step_valid;
  logic [       ADJ_W-1:0] pqual_step;
  logic [         TPL-1:0] pqual_pre_mark;

  rft_itr #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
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
      .lregs_phase_load(lregs_phase_load),
      .lregs_phase_step_valid(lregs_phase_step_valid),
      .lregs_phase_step(lregs_phase_step),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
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
  int slips_checked;
  int pre_checked;
  int mismatches;

  // one stimulus line
  logic [31:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  // reads the line of cycle `cycle` and drives it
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
      lregs_phase_load[t] <= stim[4][t];
      lregs_phase_step_valid[t] <= stim[5][t];
      lregs_phase_step[t*STEP_W+:STEP_W] <= stim[6+t][STEP_W-1:0];
      lregs_trk_ctrl[t*REG_W+:REG_W] <= stim[10+t];
      lregs_bit_period[t*REG_W+:REG_W] <= stim[14+t];
      lregs_start_phase[t*REG_W+:REG_W] <= stim[18+t];
      lregs_itr_loop[t*REG_W+:REG_W] <= stim[22+t];
      lregs_itr_slip[t*REG_W+:REG_W] <= stim[26+t];
      pqual_search[t] <= stim[35][t];
      pqual_acq[t] <= stim[36][t];
      pqual_step_valid[t] <= stim[41][t];
      pqual_pre_mark[t] <= stim[43][t];
    end
    tdet_valid <= stim[30][0];
    tdet_track <= stim[31][1:0];
    tdet_y <= stim[32][7:0];
    tdet_s <= stim[33][9:0];
    tdet_flags <= stim[34][3:0];
    pqual_terr_valid <= stim[37][0];
    pqual_terr_track <= stim[38][1:0];
    pqual_terr <= stim[39][11:0];
    pqual_terr_freeze <= stim[40][0];
    pqual_step <= stim[42][ADJ_W-1:0];
  endtask

  // compares the outputs seen during cycle `cycle` with the model
  task automatic check_cycle();
    int fields;
    logic [31:0] expect_words[EXPECT_FIELDS];
    logic [15:0] expect_event;
    logic bad;
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", expect_words[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));
    expect_event = expect_words[5][0] ? 16'(1) << EVT_SLIP : 16'h0;
    bad = itr_valid !== expect_words[1][0] || itr_sample !== expect_words[3][9:0] ||
        itr_flags !== expect_words[4][3:0] || itr_event !== expect_event;
    for (int t = 0; t < TPL; t++) begin
      if (itr_freq_state[t*PERIOD_W+:PERIOD_W] !== expect_words[6+t][PERIOD_W-1:0]) bad = 1'b1;
    end
    if (expect_words[0][0]) begin
      bad = bad || itr_track !== expect_words[2][1:0] || itr_event_track !== expect_words[2][1:0];
    end
    cycles_checked++;
    if (expect_words[1][0]) words_checked++;
    if (expect_words[5][0]) slips_checked++;
    if (expect_words[4][3]) pre_checked++;
    if (bad) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display(
            "mismatch in cycle %0d: expected valid %0d track %0d sample %0d flags %0d event %h",
            cycle, expect_words[1][0], expect_words[2][1:0], $signed(expect_words[3][9:0]),
            expect_words[4][3:0], expect_event);
        $display("                   seen     valid %0d track %0d sample %0d flags %0d event %h",
                 itr_valid, itr_track, $signed(itr_sample), itr_flags, itr_event);
        for (int t = 0; t < TPL; t++) begin
          $display("                   period %0d expected %h seen %h", t, expect_words[6+t],
                   itr_freq_state[t*PERIOD_W+:PERIOD_W]);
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
    lregs_phase_load = '0;
    lregs_phase_step_valid = '0;
    lregs_phase_step = '0;
    tdet_valid = 1'b0;
    tdet_track = '0;
    tdet_y = '0;
    tdet_s = '0;
    tdet_flags = '0;
    pqual_search = '0;
    pqual_acq = '0;
    pqual_terr_valid = 1'b0;
    pqual_terr_track = '0;
    pqual_terr = '0;
    pqual_terr_freeze = 1'b0;
    pqual_step_valid = '0;
    pqual_step = '0;
    pqual_pre_mark = '0;
    cycle = 0;
    cycles_checked = 0;
    words_checked = 0;
    slips_checked = 0;
    pre_checked = 0;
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

    // nothing may be left over in either file
    if ($fscanf(stim_fd, "%h", stim[0]) == 1)
      fail("stim.txt holds more lines than config.txt says");
    if ($fscanf(expect_fd, "%h", stim[0]) == 1)
      fail("expect.txt holds more lines than config.txt says");
    $display("checks: %0d cycles, %0d words, %0d slip events, %0d preamble marks, %0d mismatches",
             cycles_checked, words_checked, slips_checked, pre_checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d cycles differ from the model", mismatches));
    if (words_checked == 0) fail("no output word was checked");
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    wait (total_cycles > 0);
    repeat (total_cycles + WATCHDOG_MARGIN) @(posedge clk);
    fail("watchdog: the case did not finish");
  end

endmodule
