// Asperity and dropout detectors of the front end, word by word against the
// chapter's filter arithmetic. Each track steps between two constant levels,
// at settings where the baseline or the envelope crosses its threshold within
// a few units of 2^-8 h, so a change of the filters' truncation moves an
// event by one or more words.
`timescale 1ns / 1ps

module tb_fe_env;

  localparam int TPL = 4;
  localparam int REG_W = 32;
  localparam int SEGMENT = 150;
  localparam int SEGMENTS = 4;
  localparam int ENABLE_FRAME = 4;
  localparam int EVT_TA = 1;
  localparam int EVT_DROPOUT = 2;
  localparam real HALF_PERIOD = 1.5;

  // per track: the two levels, TA_SHIFT, TA_THRESH, TA_RELEASE, ENV_SHIFT,
  // DO_THRESH, DO_COUNT; a threshold of 0xFF or 0 keeps a detector idle
  int                   level_a           [TPL] = '{15, 21, 3, 10};
  int                   level_b           [TPL] = '{0, 1, -5, -5};
  int                   ta_shift          [TPL] = '{4, 4, 3, 3};
  int                   ta_thresh         [TPL] = '{255, 255, 5, 5};
  int                   ta_release        [TPL] = '{255, 255, 1, 1};
  int                   env_shift         [TPL] = '{2, 2, 4, 4};
  int                   do_thresh         [TPL] = '{2, 3, 0, 0};
  int                   do_count          [TPL] = '{1, 1, 1, 1};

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

  // model state per track, from the chapter's stage 2 and 3
  longint base[TPL];
  longint env[TPL];
  bit ta[TPL];
  bit dropout[TPL];
  int low_run[TPL];
  int words[TPL];
  int events_seen[TPL];
  int errors = 0;

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fe_valid && int'(fe_track) < TPL) begin
      automatic int t = int'(fe_track);
      automatic longint xd = longint'($signed(fe_sample));
      automatic longint mag = xd < 0 ? -xd : xd;
      automatic longint base_next = base[t] + floor_shift(xd * 256 - base[t], ta_shift[t]);
      automatic longint env_next = env[t] + floor_shift(mag * 256 - env[t], env_shift[t]);
      automatic longint base_mag = base_next < 0 ? -base_next : base_next;
      automatic bit ta_next = base_mag >= longint'(ta[t] ? ta_release[t] : ta_thresh[t]) * 512;
      automatic bit low = env_next < longint'(do_thresh[t]) * 512;
      automatic int low_run_next = low ? (low_run[t] < 255 ? low_run[t] + 1 : 255) : 0;
      automatic bit dropout_next = low && (dropout[t] || low_run_next >= do_count[t]);
      automatic bit want_ta = ta_next && !ta[t];
      automatic bit want_dropout = dropout_next && !dropout[t];
      if (fe_event_track != fe_track || fe_event[EVT_TA] != want_ta
          || fe_event[EVT_DROPOUT] != want_dropout) begin
        errors++;
        if (errors <= 10)
          $display(
              "ERROR track %0d word %0d (xd %0d): TA %0d DROPOUT %0d, model %0d %0d",
              t,
              words[t],
              xd,
              fe_event[EVT_TA],
              fe_event[EVT_DROPOUT],
              want_ta,
              want_dropout
          );
      end
      events_seen[t] += int'(want_ta) + int'(want_dropout);
      base[t] = base_next;
      env[t] = env_next;
      ta[t] = ta_next;
      dropout[t] = dropout_next;
      low_run[t] = low_run_next;
      words[t]++;
    end
  end

  function automatic logic [7:0] adc_of(input int track, input int frame);
    int segment = (frame - ENABLE_FRAME) / SEGMENT;
    if (frame < ENABLE_FRAME) return 8'd0;
    return 8'(segment % 2 == 0 ? level_a[track] : level_b[track]);
  endfunction

  initial begin
    rst_n = 1'b0;
    adc_sample = '0;
    adc_frame = 1'b0;
    lregs_trk_ctrl = '0;
    lregs_fe_asym = '0;
    lregs_agc_loop = '0;
    for (int t = 0; t < TPL; t++) begin
      // OFS_INIT 0 and the DC loop off, so xd = 2x
      lregs_fe_dc[t*REG_W+:REG_W] = 32'h6800;
      lregs_fe_ta[t*REG_W+:REG_W] = (ta_shift[t] << 16) | (ta_release[t] << 8) | ta_thresh[t];
      lregs_fe_dropout[t*REG_W+:REG_W] = (env_shift[t] << 16) | (do_count[t] << 8) | do_thresh[t];
      base[t] = 0;
      env[t] = 0;
      ta[t] = 1'b0;
      dropout[t] = 1'b0;
      low_run[t] = 0;
      words[t] = 0;
      events_seen[t] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int frame = 0; frame < ENABLE_FRAME + SEGMENT * SEGMENTS; frame++) begin
      for (int t = 0; t < TPL; t++) begin
        @(posedge clk);
        adc_frame  <= t == 0;
        adc_sample <= adc_of(t, frame);
        if (frame == ENABLE_FRAME - 2) lregs_trk_ctrl[t*REG_W+:REG_W] <= 32'h1;
      end
    end
    repeat (16) @(posedge clk);
    for (int t = 0; t < TPL; t++) begin
      $display("track %0d: %0d words, %0d events", t, words[t], events_seen[t]);
      if (words[t] < SEGMENT * SEGMENTS - 8) begin
        $display("ERROR track %0d: only %0d words", t, words[t]);
        errors++;
      end
      if (events_seen[t] < SEGMENTS / 2) begin
        $display("ERROR track %0d: the model expects only %0d events", t, events_seen[t]);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
