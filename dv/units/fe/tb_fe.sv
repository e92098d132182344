// Offset-code testbench: four tracks whose DC offset sits exactly on an integer
// code behind an AFE that subtracts the code it receives, two without offset
// hysteresis and two with 3/16 of a code
`timescale 1ns / 1ps

module tb_fe;

  localparam int TPL = 4;
  localparam int REG_W = 32;
  localparam int FRAMES = 8000;
  localparam int SETTLE_FRAMES = 2000;
  localparam int AFE_LATENCY = 2;
  localparam int OFFSET = 5;
  localparam real NOISE = 1.5;
  localparam int TOGGLES_WITHOUT_HYST = 8;
  localparam int HYST_GAIN = 3;
  localparam real HALF_PERIOD = 1.5;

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
  int changes[TPL];
  int frame;
  int seed;

  always @(posedge clk) begin
    if (rst_n && fe_valid) begin
      if (frame >= SETTLE_FRAMES && int'($signed(fe_ofs_code)) != sent[fe_track])
        changes[fe_track]++;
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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rst_n = 1'b0;
    adc_sample = '0;
    adc_frame = 1'b0;
    lregs_trk_ctrl = '0;
    lregs_fe_asym = '0;
    for (int t = 0; t < TPL; t++) begin
      // OFS_INIT = OFFSET, DC_SHIFT 8, DC_FAST_SHIFT 6
      lregs_fe_dc[t*REG_W+:REG_W] = 32'h6800 | OFFSET;
      // asperity and dropout detectors out of reach
      lregs_fe_ta[t*REG_W+:REG_W] = 32'h4_FFFF;
      lregs_fe_dropout[t*REG_W+:REG_W] = 32'h4_2000;
      lregs_agc_loop[t*REG_W+:REG_W] = t < 2 ? 32'h0 : 32'h30;
      sent[t] = OFFSET;
      changes[t] = 0;
      for (int d = 0; d <= AFE_LATENCY; d++) applied[t][d] = OFFSET;
    end
    frame = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (frame = 0; frame < FRAMES; frame++) begin
      for (int t = 0; t < TPL; t++) begin
        @(posedge clk);
        adc_frame  <= t == 0;
        adc_sample <= adc_of(t);
        if (frame == 10) lregs_trk_ctrl[t*REG_W+:REG_W] <= 32'h9;
      end
      for (int t = 0; t < TPL; t++) begin
        for (int d = AFE_LATENCY; d > 0; d--) applied[t][d] = applied[t][d-1];
        applied[t][0] = sent[t];
      end
    end
    repeat (8) @(posedge clk);
    for (int t = 0; t < TPL; t++) begin
      $display("track %0d, OFS_HYST %0d: %0d code changes in the last %0d frames", t,
               t < 2 ? 0 : 3, changes[t], FRAMES - SETTLE_FRAMES);
    end
    if (changes[0] + changes[1] < TOGGLES_WITHOUT_HYST)
      $fatal(
          1, "TEST FAILED: the offset does not sit on a code boundary, so the case shows nothing"
      );
    if (HYST_GAIN * (changes[2] + changes[3]) > changes[0] + changes[1])
      $fatal(1, "TEST FAILED: hysteresis cut the code changes by less than %0d times", HYST_GAIN);
    $display("TEST PASSED");
    $finish;
  end

endmodule
