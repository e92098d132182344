// Servo front testbench: conditioning, pulses, divider and position together, replayed from a case folder
`timescale 1ns / 1ps

module tb_srv_front;

  localparam int HEADS = 4;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 18;
  localparam int EXPECT_FIELDS = 22;
  localparam int CONFIG_FIELDS = 8;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic clk;
  logic rst_n;
  logic [7:0] servo_sample;
  logic servo_frame;
  logic [HEADS-1:0] srv_enable;
  logic [HEADS-1:0] srv_reverse;
  logic [HEADS*13-1:0] srv_pitch_init;
  logic [HEADS*4-1:0] srv_thr_frac;
  logic [HEADS*4-1:0] srv_amp_decay;
  logic [HEADS*4-1:0] srv_dc_shift;
  logic [HEADS*12-1:0] srv_thr_min;
  logic [HEADS*12-1:0] srv_amp_init;
  logic [HEADS*16-1:0] srv_pes_k;
  logic [HEADS*16-1:0] srv_pes_r0;
  logic [HEADS*2-1:0] frm_d;
  logic [HEADS*13-1:0] frm_pitch_int;
  logic [HEADS*2-1:0] frm_state;
  logic frm_close;
  logic [1:0] frm_close_head;
  logic frm_bad;
  logic frm_lock;
  logic [22:0] frm_n1;
  logic [22:0] frm_d1;
  logic [22:0] frm_n2;
  logic [22:0] frm_d2;
  logic frm_lpos_bit;
  logic frm_lpos_erased;
  logic [1:0] cond_head;
  logic cond_active;
  logic [15:0] cond_count;
  logic cond_y_valid;
  logic [11:0] cond_y;
  logic [11:0] cond_thr;
  logic [1:0] cond_d;
  logic cond_restart;
  logic [HEADS*12-1:0] cond_amp;
  logic div_frac_valid;
  logic [5:0] div_frac_f;
  logic [1:0] div_head;
  logic div_active;
  logic div_ratio_valid;
  logic [15:0] div_ratio_q;
  logic [1:0] pulse_div_head;
  logic pulse_div_active;
  logic pulse_frac_valid;
  logic [11:0] pulse_frac_num;
  logic [12:0] pulse_frac_den;
  logic [1:0] pulse_head;
  logic pulse_active;
  logic [15:0] pulse_now;
  logic pulse_stripe_valid;
  logic [22:0] pulse_stripe_time;
  logic pos_ratio_start;
  logic [1:0] pos_ratio_head;
  logic [22:0] pos_ratio_num;
  logic [22:0] pos_ratio_den;
  logic pos_rec_valid;
  logic [1:0] pos_rec_head;
  logic [63:0] pos_rec;

  rft_srv_cond u_cond (
      .clk(clk),
      .rst_n(rst_n),
      .servo_sample(servo_sample),
      .servo_frame(servo_frame),
      .srv_enable(srv_enable),
      .srv_pitch_init(srv_pitch_init),
      .srv_thr_frac(srv_thr_frac),
      .srv_amp_decay(srv_amp_decay),
      .srv_dc_shift(srv_dc_shift),
      .srv_thr_min(srv_thr_min),
      .srv_amp_init(srv_amp_init),
      .frm_d(frm_d),
      .cond_head(cond_head),
      .cond_active(cond_active),
      .cond_count(cond_count),
      .cond_y_valid(cond_y_valid),
      .cond_y(cond_y),
      .cond_thr(cond_thr),
      .cond_d(cond_d),
      .cond_restart(cond_restart),
      .cond_amp(cond_amp)
  );

  rft_srv_pulse u_pulse (
      .clk(clk),
      .rst_n(rst_n),
      .cond_head(cond_head),
      .cond_active(cond_active),
      .cond_count(cond_count),
      .cond_y_valid(cond_y_valid),
      .cond_y(cond_y),
      .cond_thr(cond_thr),
      .cond_d(cond_d),
      .cond_restart(cond_restart),
      .srv_reverse(srv_reverse),
      .frm_state(frm_state),
      .frm_pitch_int(frm_pitch_int),
      .div_frac_valid(div_frac_valid),
      .div_frac_f(div_frac_f),
      .pulse_div_head(pulse_div_head),
      .pulse_div_active(pulse_div_active),
      .pulse_frac_valid(pulse_frac_valid),
      .pulse_frac_num(pulse_frac_num),
      .pulse_frac_den(pulse_frac_den),
      .pulse_head(pulse_head),
      .pulse_active(pulse_active),
      .pulse_now(pulse_now),
      .pulse_stripe_valid(pulse_stripe_valid),
      .pulse_stripe_time(pulse_stripe_time)
  );

  rft_srv_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .pulse_div_head(pulse_div_head),
      .pulse_div_active(pulse_div_active),
      .pulse_frac_valid(pulse_frac_valid),
      .pulse_frac_num(pulse_frac_num),
      .pulse_frac_den(pulse_frac_den),
      .pos_ratio_start(pos_ratio_start),
      .pos_ratio_head(pos_ratio_head),
      .pos_ratio_num(pos_ratio_num),
      .pos_ratio_den(pos_ratio_den),
      .div_head(div_head),
      .div_active(div_active),
      .div_frac_valid(div_frac_valid),
      .div_frac_f(div_frac_f),
      .div_ratio_valid(div_ratio_valid),
      .div_ratio_q(div_ratio_q)
  );

  rft_srv_pos u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_bad(frm_bad),
      .frm_lock(frm_lock),
      .frm_n1(frm_n1),
      .frm_d1(frm_d1),
      .frm_n2(frm_n2),
      .frm_d2(frm_d2),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .srv_enable(srv_enable),
      .srv_pes_k(srv_pes_k),
      .srv_pes_r0(srv_pes_r0),
      .div_head(div_head),
      .div_active(div_active),
      .div_ratio_valid(div_ratio_valid),
      .div_ratio_q(div_ratio_q),
      .pos_ratio_start(pos_ratio_start),
      .pos_ratio_head(pos_ratio_head),
      .pos_ratio_num(pos_ratio_num),
      .pos_ratio_den(pos_ratio_den),
      .pos_rec_valid(pos_rec_valid),
      .pos_rec_head(pos_rec_head),
      .pos_rec(pos_rec)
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
  int mismatches;
  int filtered_checked;
  int fractions_checked;
  int stripes_checked;
  int records_checked;
  int restarts_checked;

  logic [63:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  // settings of each head, one line of config.txt each
  task automatic read_settings();
    logic [31:0] setting[CONFIG_FIELDS];
    for (int h = 0; h < HEADS; h++) begin
      for (int i = 0; i < CONFIG_FIELDS; i++) config_next(setting[i]);
      srv_pitch_init[h*13+:13] = setting[0][12:0];
      srv_thr_frac[h*4+:4] = setting[1][3:0];
      srv_amp_decay[h*4+:4] = setting[2][3:0];
      srv_dc_shift[h*4+:4] = setting[3][3:0];
      srv_thr_min[h*12+:12] = setting[4][11:0];
      srv_amp_init[h*12+:12] = setting[5][11:0];
      srv_pes_k[h*16+:16] = setting[6][15:0];
      srv_pes_r0[h*16+:16] = setting[7][15:0];
    end
    if (config_words.size() != 0) fail("config.txt holds more settings than the heads take");
  endtask

  task automatic drive_line();
    int fields;
    fields = 0;
    for (int i = 0; i < STIM_FIELDS; i++) fields += $fscanf(stim_fd, "%h", stim[i]);
    if (fields != STIM_FIELDS) fail($sformatf("stim.txt line %0d is not parsed", cycle + 1));
    rst_n <= stim[0][0];
    servo_sample <= stim[1][7:0];
    servo_frame <= stim[2][0];
    srv_enable <= stim[3][HEADS-1:0];
    srv_reverse <= stim[4][HEADS-1:0];
    frm_d <= stim[5][HEADS*2-1:0];
    frm_pitch_int <= stim[6][HEADS*13-1:0];
    frm_state <= stim[7][HEADS*2-1:0];
    frm_close <= stim[8][0];
    frm_close_head <= stim[9][1:0];
    frm_bad <= stim[10][0];
    frm_lock <= stim[11][0];
    frm_n1 <= stim[12][22:0];
    frm_d1 <= stim[13][22:0];
    frm_n2 <= stim[14][22:0];
    frm_d2 <= stim[15][22:0];
    frm_lpos_bit <= stim[16][0];
    frm_lpos_erased <= stim[17][0];
  endtask

  task automatic report(input string what, input logic [63:0] expected, input logic [63:0] seen);
    mismatches++;
    if (mismatches <= MAX_REPORTS)
      $display("mismatch in cycle %0d: %s expected %h seen %h", cycle, what, expected, seen);
  endtask

  task automatic check_cycle();
    int fields;
    logic [63:0] e[EXPECT_FIELDS];
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", e[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));

    // cond word and amplitude status
    if ({cond_head, cond_active, cond_count, cond_y_valid, cond_y, cond_thr, cond_d, cond_restart} !==
        {e[0][1:0], e[1][0], e[2][15:0], e[3][0], e[4][11:0], e[5][11:0], e[6][1:0], e[7][0]})
      report(
          "cond word {head active count y_valid y thr d restart}", 64'({
          e[0][1:0], e[1][0], e[2][15:0], e[3][0], e[4][11:0], e[5][11:0], e[6][1:0], e[7][0]}),
          64'({
          cond_head, cond_active, cond_count, cond_y_valid, cond_y, cond_thr, cond_d, cond_restart
          }));
    if (cond_amp !== e[8][HEADS*12-1:0]) report("cond_amp", e[8], 64'(cond_amp));
    if (e[3][0]) filtered_checked++;
    if (e[7][0]) restarts_checked++;

    // fraction request
    // the operands are only read with a valid request
    if ({pulse_div_head, pulse_div_active, pulse_frac_valid} !== {e[9][1:0], e[10][0], e[11][0]} ||
        (e[11][0] && {pulse_frac_num, pulse_frac_den} !== {e[12][11:0], e[13][12:0]}))
      report("fraction request {head active valid num den}", 64'({
             e[9][1:0], e[10][0], e[11][0], e[12][11:0], e[13][12:0]}), 64'({
             pulse_div_head, pulse_div_active, pulse_frac_valid, pulse_frac_num, pulse_frac_den}));
    if (e[11][0]) fractions_checked++;

    // pulse word
    if ({pulse_head, pulse_active, pulse_now, pulse_stripe_valid, pulse_stripe_time} !==
        {e[14][1:0], e[15][0], e[16][15:0], e[17][0], e[18][22:0]})
      report("pulse word {head active now stripe_valid stripe_time}", 64'({
             e[14][1:0], e[15][0], e[16][15:0], e[17][0], e[18][22:0]}), 64'({
             pulse_head, pulse_active, pulse_now, pulse_stripe_valid, pulse_stripe_time}));
    if (e[17][0]) stripes_checked++;

    // record
    if (pos_rec_valid !== e[19][0]) report("pos_rec_valid", e[19], 64'(pos_rec_valid));
    else if (e[19][0]) begin
      records_checked++;
      if (pos_rec_head !== e[20][1:0]) report("pos_rec_head", e[20], 64'(pos_rec_head));
      if (pos_rec !== e[21]) report("pos_rec", e[21], pos_rec);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    servo_sample = '0;
    servo_frame = 1'b0;
    srv_enable = '0;
    srv_reverse = '0;
    frm_d = '0;
    frm_pitch_int = '0;
    frm_state = '0;
    frm_close = 1'b0;
    frm_close_head = '0;
    frm_bad = 1'b0;
    frm_lock = 1'b0;
    frm_n1 = '0;
    frm_d1 = '0;
    frm_n2 = '0;
    frm_d2 = '0;
    frm_lpos_bit = 1'b0;
    frm_lpos_erased = 1'b0;
    cycle = 0;
    mismatches = 0;
    filtered_checked = 0;
    fractions_checked = 0;
    stripes_checked = 0;
    records_checked = 0;
    restarts_checked = 0;
    open_case();
    read_settings();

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
        "checks: %0d cycles, %0d filtered samples, %0d restarts, %0d fractions, %0d stripes, %0d records, %0d mismatches",
        total_cycles, filtered_checked, restarts_checked, fractions_checked, stripes_checked,
        records_checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d values differ from the model", mismatches));
    if (filtered_checked == 0 || fractions_checked == 0 || stripes_checked == 0 || records_checked == 0)
      fail("a kind of word was never checked");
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
