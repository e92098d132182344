// Gain loop in a whole lane: four tracks of NRZ data held for two samples a
// bit, behind an AFE whose VGA follows the assumed law. By default the data
// is random and read at -10 to +6 dB from the level that the target expects,
// and the loop must bring every track to the target amplitude on the
// tentative detector's decisions, stepping the VGA code where the fine gain
// leaves its window, and once at most where it needs 0.5 or 2.0. With
// +search the tracks start with VGA codes far too high or far too low, the qualifier is armed and finds no tone in the
// alternating data, and the range search must bring every track between
// the dropout threshold and full scale.
`timescale 1ns / 1ps

module tb_agc_lane;

  localparam int TPL = 4;
  localparam int FRAMES = 4000;
  localparam int AFE_LATENCY = 2;
  localparam real TARGET = 32.0;
  localparam real TOLERANCE = 0.04;
  localparam real NOISE = 1.0;
  localparam real HALF_PERIOD = 1.5;

  // register offsets and values
  localparam logic [11:0] R_TRK_CTRL = 12'h000;
  localparam logic [11:0] R_AGC_LOOP = 12'h034;
  localparam logic [11:0] R_TRK_LOOP_GAIN = 12'h078;
  localparam logic [11:0] R_AGC_CFG = 12'h030;
  localparam logic [11:0] R_PRE_CFG = 12'h068;
  // LOOP_EN, TRK_SHIFT 9, VGA_LATENCY 4
  localparam logic [31:0] AGC_LOOP_VALUE = 32'h0004_9001;
  // LOOP_EN, SEARCH_EN, VGA_LATENCY 4, SEARCH_STEP 8, SEARCH_DWELL 24
  localparam logic [31:0] AGC_SEARCH_VALUE = 32'h1884_0003;
  // QUAL_EN, LEN 256, ACQ_LEN 8, PRE_AMP 64
  localparam logic [31:0] PRE_CFG_VALUE = 32'h4008_1001;
  localparam real DROPOUT_LEVEL = 8.0;
  localparam real FULL_SCALE = 127.0;

  logic              clk;
  logic              rst_n;
  logic [       7:0] adc_sample;
  logic              adc_frame;
  logic              afe_valid;
  logic [       1:0] afe_track;
  logic [       7:0] afe_vga;
  logic [       7:0] afe_offset;
  logic              lreg_req;
  logic              lreg_write;
  logic [       1:0] lreg_track;
  logic [      11:0] lreg_addr;
  logic [      31:0] lreg_wdata;
  logic              lreg_ack;
  logic [      31:0] lreg_rdata;
  logic              lreg_err;
  logic              lreg_irq;
  logic [   TPL-1:0] wr_tready;
  logic              wb_strobe;
  logic [       1:0] wb_track;
  logic              wb_nrz;
  logic [       2:0] wb_precomp;
  logic [   TPL-1:0] wb_gate;
  logic [      63:0] seg_rd_data;
  logic [ TPL*3-1:0] seg_count;
  logic [TPL*12-1:0] seg_head_row;
  logic [ TPL*9-1:0] seg_head_meta;
  logic [TPL*18-1:0] frm_pos;
  logic [   TPL-1:0] frm_pos_found;
  logic [   TPL-1:0] frm_active;
  logic [   TPL-1:0] lregs_enable;

  rft_lane #(
      .TRACKS_PER_LANE(TPL),
      .FIR_TAPS(10)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_frame(adc_frame),
      .afe_valid(afe_valid),
      .afe_track(afe_track),
      .afe_vga(afe_vga),
      .afe_offset(afe_offset),
      .wr_tdata('0),
      .wr_tvalid('0),
      .wr_tready(wr_tready),
      .wr_tlast('0),
      .wb_strobe(wb_strobe),
      .wb_track(wb_track),
      .wb_nrz(wb_nrz),
      .wb_precomp(wb_precomp),
      .wb_gate(wb_gate),
      .ppp_cfg('0),
      .ppp_event_list('0),
      .lreg_req(lreg_req),
      .lreg_write(lreg_write),
      .lreg_track(lreg_track),
      .lreg_addr(lreg_addr),
      .lreg_wdata(lreg_wdata),
      .lreg_ack(lreg_ack),
      .lreg_rdata(lreg_rdata),
      .lreg_err(lreg_err),
      .lreg_irq(lreg_irq),
      .seg_rd_req(1'b0),
      .seg_rd_track(2'd0),
      .seg_rd_beat(3'd0),
      .seg_rd_data(seg_rd_data),
      .seg_pop(1'b0),
      .seg_pop_track(2'd0),
      .seg_count(seg_count),
      .seg_head_row(seg_head_row),
      .seg_head_meta(seg_head_meta),
      .frm_pos(frm_pos),
      .frm_pos_found(frm_pos_found),
      .frm_active(frm_active),
      .lregs_enable(lregs_enable),
      .out_event(16'd0),
      .out_event_track(2'd0)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // head and AFE per track: level at VGA code 128, the codes the AFE holds
  // and applies AFE_LATENCY frames after it received them
  real level[TPL] = '{10.0, 64.0, 40.0, 16.0};
  int search_vga[TPL] = '{248, 8, 128, 200};
  bit search;
  int vga_held[TPL];
  int vga_applied[TPL][AFE_LATENCY+1];
  int seed;
  int bit_value[TPL];
  int vga_steps[TPL];

  always @(posedge clk) begin
    if (rst_n && afe_valid) begin
      if (int'(afe_vga) != vga_held[afe_track]) vga_steps[afe_track]++;
      vga_held[afe_track] <= int'(afe_vga);
    end
  end

  // assumed VGA law, 6.02 dB per 16 codes around code 128
  function automatic real vga_scale(input int code);
    return 2.0 ** ($itor(code - 128) / 16.0);
  endfunction

  function automatic logic [7:0] adc_of(input int track, input int frame_index);
    real value;
    int  code;
    if (frame_index % 2 == 0)
      bit_value[track] = search ? -bit_value[track] : ($urandom() % 2) * 2 - 1;
    value = level[track] * vga_scale(vga_applied[track][AFE_LATENCY]);
    value = value * bit_value[track] + NOISE * $itor($dist_normal(seed, 0, 1000)) / 1000.0;
    code  = $rtoi($floor(value + 0.5));
    if (code > 127) code = 127;
    if (code < -128) code = -128;
    if (!search && code == 127) code = 126;
    if (!search && code == -128) code = -127;
    return 8'(code);
  endfunction

  task automatic reg_access(input logic write, input int track, input logic [11:0] addr,
                            input logic [31:0] data, output logic [31:0] result);
    @(posedge clk);
    lreg_req   <= 1'b1;
    lreg_write <= write;
    lreg_track <= 2'(track);
    lreg_addr  <= addr;
    lreg_wdata <= data;
    @(posedge clk);
    lreg_req <= 1'b0;
    while (!lreg_ack) @(posedge clk);
    result = lreg_rdata;
  endtask

  logic [31:0] unused;
  logic [31:0] state_word;
  real effective;
  int failures;

  // ADC stream, one sample per slot
  int frame;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    search = $test$plusargs("search");
    if (search) level = '{16.0, 40.0, 40.0, 30.0};
    adc_sample = '0;
    adc_frame  = 1'b0;
    for (int t = 0; t < TPL; t++) begin
      vga_held[t]  = 128;
      vga_steps[t] = 0;
      bit_value[t] = 1;
      for (int d = 0; d <= AFE_LATENCY; d++) vga_applied[t][d] = 128;
    end
    wait (rst_n);
    for (frame = 0; frame < 2 * FRAMES; frame++) begin
      for (int t = 0; t < TPL; t++) begin
        @(posedge clk);
        adc_frame  <= t == 0;
        adc_sample <= adc_of(t, frame);
      end
      for (int t = 0; t < TPL; t++) begin
        for (int d = AFE_LATENCY; d > 0; d--) vga_applied[t][d] = vga_applied[t][d-1];
        vga_applied[t][0] = vga_held[t];
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    lreg_req = 1'b0;
    lreg_write = 1'b0;
    lreg_track = '0;
    lreg_addr = '0;
    lreg_wdata = '0;
    failures = 0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (search) begin
      for (int t = 0; t < TPL; t++) begin
        reg_access(1'b1, t, R_AGC_CFG, 32'h100 | (search_vga[t] << 16), unused);
        reg_access(1'b1, t, R_AGC_LOOP, AGC_SEARCH_VALUE, unused);
        reg_access(1'b1, t, R_PRE_CFG, PRE_CFG_VALUE, unused);
      end
    end else begin
      for (int t = 0; t < TPL; t++) reg_access(1'b1, t, R_AGC_LOOP, AGC_LOOP_VALUE, unused);
    end
    for (int t = 0; t < TPL; t++) reg_access(1'b1, t, R_TRK_CTRL, 32'h1, unused);
    repeat (FRAMES * TPL) @(posedge clk);
    for (int t = 0; t < TPL; t++) begin
      reg_access(1'b0, t, R_TRK_LOOP_GAIN, '0, state_word);
      effective = level[t] * vga_scale(int'(state_word[23:16])) * $itor(state_word[9:0]) / 256.0;
      $display(
          "track %0d: level %0.1f, VGA code %0d (%0d changes), fine gain %0.3f, amplitude %0.2f",
          t, level[t], state_word[23:16], vga_steps[t], $itor(state_word[9:0]) / 256.0, effective);
      if (search) begin
        if (effective < DROPOUT_LEVEL || effective >= FULL_SCALE) begin
          $display("ERROR: track %0d searched to amplitude %0.2f", t, effective);
          failures++;
        end
      end else if (effective < TARGET * (1.0 - TOLERANCE) ||
                   effective > TARGET * (1.0 + TOLERANCE)) begin
        $display("ERROR: track %0d settled at amplitude %0.2f, target %0.1f", t, effective, TARGET);
        failures++;
      end
    end
    if (!search && vga_steps[0] == 0) begin
      $display("ERROR: track 0 needs a fine gain of 3.2 but never stepped its VGA code");
      failures++;
    end
    // The fine gain starts at 1.0, and the loop may overshoot an outer edge
    // once on the way, but a gain on an edge must not toggle the code.
    if (!search && (vga_steps[1] > 1 || vga_steps[3] > 1)) begin
      $display(
          "ERROR: tracks 1 and 3 need a fine gain of 0.5 and 2.0 but stepped %0d and %0d times",
          vga_steps[1], vga_steps[3]);
      failures++;
    end
    if (search && vga_steps[2] != 0) begin
      $display("ERROR: track 2 starts inside the range but its VGA code moved");
      failures++;
    end
    if (failures != 0) $fatal(1, "TEST FAILED: %0d tracks off target", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
