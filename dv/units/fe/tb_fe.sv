// Front-end offset code testbench, with offset hysteresis by default and held
// words under +scenario=hold_band
`timescale 1ns / 1ps

module tb_fe;

  localparam int TPL = 4;
  localparam int REG_W = 32;
  localparam int AFE_LATENCY = 2;
  localparam int OFFSET = 5;
  localparam real NOISE = 1.5;
  localparam logic [REG_W-1:0] CTRL_RUN = 32'h9;
  localparam logic [REG_W-1:0] CTRL_HOLD = 32'hD;
  localparam logic [REG_W-1:0] LOOP_HYST = 32'h30;
  localparam real HALF_PERIOD = 1.5;

  // offset hysteresis scenario
  localparam int HYST_FRAMES = 8000;
  localparam int HYST_SETTLE_FRAMES = 2000;
  localparam int TOGGLES_WITHOUT_HYST = 8;
  localparam int HYST_GAIN = 3;

  // hold band scenario
  localparam int HOLD_ROUNDS = 24;
  localparam int HOLD_SETTLE_FRAMES = 400;
  localparam int FREE_FRAMES = 200;
  localparam int HOLD_FRAMES = 10;
  localparam int NARROW_FRAMES = 20;

  logic                 clk;
  logic                 rst_n;
  logic [          7:0] adc_sample;
  logic                 adc_frame;
  logic [TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [TPL*REG_W-1:0] lregs_fe_dc;
  logic [TPL*REG_W-1:0] lregs_fe_asym;
  logic [TPL*REG_W-1:0] lregs_fe_ta;
  logic [TPL*REG_W-1:0] lregs_fe_dropout;
  logic [TPL*REG_W-1:0] lregs_agc_loop;
  logic                 fe_valid;
  logic [          1:0] fe_track;
  logic [          9:0] fe_sample;
  logic [          3:0] fe_flags;
  logic [          7:0] fe_ofs_code;
  logic [         15:0] fe_event;
  logic [          1:0] fe_event_track;
  logic [      TPL-1:0] fe_ta_active;
  logic [      TPL-1:0] fe_dropout_active;

  rft_fe #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_frame(adc_frame),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_fe_dc(lregs_fe_dc),
      .lregs_fe_asym(lregs_fe_asym),
      .lregs_fe_ta(lregs_fe_ta),
      .lregs_fe_dropout(lregs_fe_dropout),
      .lregs_agc_loop(lregs_agc_loop),
      .fe_valid(fe_valid),
      .fe_track(fe_track),
      .fe_sample(fe_sample),
      .fe_flags(fe_flags),
      .fe_ofs_code(fe_ofs_code),
      .fe_event(fe_event),
      .fe_event_track(fe_event_track),
      .fe_ta_active(fe_ta_active),
      .fe_dropout_active(fe_dropout_active)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // AFE: the code of each track reaches its samples AFE_LATENCY frames after
  // the front end sends it
  int applied[TPL][AFE_LATENCY+1];
  int sent[TPL];
  int seed;
  string scenario;

  // offset hysteresis results
  int changes[TPL];
  int frame;

  // hold band results
  bit held;
  int held_moves[TPL];
  int moved_rounds;

  // Code changes after settling, and moves on a held estimate. A held
  // estimate does not move, so its code may change at most once while the
  // hold lasts.
  always @(posedge clk) begin
    if (rst_n && fe_valid) begin
      if (frame >= HYST_SETTLE_FRAMES && int'($signed(fe_ofs_code)) != sent[fe_track])
        changes[fe_track]++;
      if (held && int'($signed(fe_ofs_code)) != sent[fe_track]) begin
        held_moves[fe_track]++;
        if (held_moves[fe_track] > 1)
          $error(
              "track %0d: offset code moved %0d times on one held estimate",
              fe_track,
              held_moves[fe_track]
          );
      end
      sent[fe_track] <= int'($signed(fe_ofs_code));
    end
  end

  function automatic logic [7:0] adc_of(input int track);
    int value;
    value = OFFSET + $rtoi($floor(NOISE * $itor($dist_normal(seed, 0, 1000)) / 1000.0 + 0.5));
    value = value - applied[track][AFE_LATENCY];
    if (value > 126) value = 126;
    if (value < -127) value = -127;
    return 8'(value);
  endfunction

  task automatic run_frame(input bit start_tracks);
    for (int t = 0; t < TPL; t++) begin
      @(posedge clk);
      adc_frame  <= t == 0;
      adc_sample <= adc_of(t);
      if (start_tracks) lregs_trk_ctrl[t*REG_W+:REG_W] <= CTRL_RUN;
    end
    for (int t = 0; t < TPL; t++) begin
      for (int d = AFE_LATENCY; d > 0; d--) applied[t][d] = applied[t][d-1];
      applied[t][0] = sent[t];
    end
  endtask

  task automatic run_frames(input int frames);
    repeat (frames) run_frame(1'b0);
  endtask

  // Offset hysteresis: four tracks whose DC offset sits exactly on an integer
  // code, two without OFS_HYST and two with 3/16 of a code
  task automatic run_offset_hyst();
    for (frame = 0; frame < HYST_FRAMES; frame++) run_frame(frame == 10);
    repeat (8) @(posedge clk);
    for (int t = 0; t < TPL; t++) begin
      $display("track %0d, OFS_HYST %0d: %0d code changes in the last %0d frames", t,
               t < 2 ? 0 : 3, changes[t], HYST_FRAMES - HYST_SETTLE_FRAMES);
    end
    if (changes[0] + changes[1] < TOGGLES_WITHOUT_HYST)
      $fatal(
          1, "TEST FAILED: the offset does not sit on a code boundary, so the case shows nothing"
      );
    if (HYST_GAIN * (changes[2] + changes[3]) > changes[0] + changes[1])
      $fatal(1, "TEST FAILED: hysteresis cut the code changes by less than %0d times", HYST_GAIN);
  endtask

  // Hold band: the same offset on every track with OFS_HYST = 3, held with
  // ADAPT_HOLD before OFS_HYST is cleared. The front-end checkers require the
  // code to cover the held estimate at once.
  task automatic run_hold_band();
    run_frames(10);
    for (int t = 0; t < TPL; t++) lregs_trk_ctrl[t*REG_W+:REG_W] <= CTRL_RUN;
    run_frames(HOLD_SETTLE_FRAMES);
    for (int round = 0; round < HOLD_ROUNDS; round++) begin
      for (int t = 0; t < TPL; t++) lregs_trk_ctrl[t*REG_W+:REG_W] <= CTRL_HOLD;
      run_frames(HOLD_FRAMES);
      for (int t = 0; t < TPL; t++) held_moves[t] = 0;
      held = 1'b1;
      for (int t = 0; t < TPL; t++) lregs_agc_loop[t*REG_W+:REG_W] <= '0;
      run_frames(NARROW_FRAMES);
      held = 1'b0;
      for (int t = 0; t < TPL; t++) if (held_moves[t] != 0) moved_rounds++;
      for (int t = 0; t < TPL; t++) begin
        lregs_trk_ctrl[t*REG_W+:REG_W] <= CTRL_RUN;
        lregs_agc_loop[t*REG_W+:REG_W] <= LOOP_HYST;
      end
      run_frames(FREE_FRAMES);
    end
    repeat (8) @(posedge clk);
    $display("%0d of %0d held tracks moved their code when OFS_HYST was cleared", moved_rounds,
             HOLD_ROUNDS * TPL);
    if (moved_rounds == 0) $fatal(1, "TEST FAILED: no held estimate lay outside its narrowed band");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "offset_hyst";
    if (scenario != "offset_hyst" && scenario != "hold_band")
      $fatal(1, "TEST FAILED: unknown scenario %s", scenario);
    rst_n = 1'b0;
    adc_sample = '0;
    adc_frame = 1'b0;
    lregs_trk_ctrl = '0;
    lregs_fe_asym = '0;
    frame = 0;
    held = 1'b0;
    moved_rounds = 0;
    for (int t = 0; t < TPL; t++) begin
      // OFS_INIT = OFFSET, DC_FAST_SHIFT 6, DC_SHIFT 8 (offset hysteresis) or
      // 6 (hold band)
      lregs_fe_dc[t*REG_W+:REG_W] = (scenario == "hold_band" ? 32'h6600 : 32'h6800) | OFFSET;
      // asperity and dropout detectors out of reach
      lregs_fe_ta[t*REG_W+:REG_W] = 32'h4_FFFF;
      lregs_fe_dropout[t*REG_W+:REG_W] = 32'h4_2000;
      lregs_agc_loop[t*REG_W+:REG_W] = scenario == "hold_band" || t >= 2 ? LOOP_HYST : '0;
      sent[t] = OFFSET;
      changes[t] = 0;
      held_moves[t] = 0;
      for (int d = 0; d <= AFE_LATENCY; d++) applied[t][d] = OFFSET;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (scenario == "hold_band") run_hold_band();
    else run_offset_hyst();
    $display("TEST PASSED");
    $finish;
  end

endmodule
