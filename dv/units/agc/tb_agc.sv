// Gain unit testbench, which replays a case folder and checks every cycle
`timescale 1ns / 1ps

module tb_agc;

  localparam int TPL = 4;
  localparam int REG_W = 32;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 8 + 3 * TPL + 8 + TPL + 3;
  localparam int EXPECT_FIELDS = 9 + TPL;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic                 clk;
  logic                 rst_n;
  logic                 fe_valid;
  logic [          1:0] fe_track;
  logic [          9:0] fe_sample;
  logic [          3:0] fe_flags;
  logic [          7:0] fe_ofs_code;
  logic [         15:0] fe_event;
  logic [      TPL-1:0] fe_dropout_active;
  logic [TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [TPL*REG_W-1:0] lregs_agc_cfg;
  logic [TPL*REG_W-1:0] lregs_agc_loop;
  logic                 tdet_valid;
  logic [          1:0] tdet_track;
  logic [          7:0] tdet_y;
  logic [          9:0] tdet_s;
  logic [          3:0] tdet_flags;
  logic [      TPL-1:0] pqual_search;
  logic [      TPL-1:0] pqual_acq;
  logic [      TPL-1:0] pqual_gain_load;
  logic [   TPL*10-1:0] pqual_gain;
  logic                 pqual_gerr_valid;
  logic [          1:0] pqual_gerr_track;
  logic [         10:0] pqual_gerr;
  logic                 agc_valid;
  logic [          1:0] agc_track;
  logic [          9:0] agc_sample;
  logic [          3:0] agc_flags;
  logic [TPL*REG_W-1:0] agc_gain_state;
  logic                 afe_valid;
  logic [          1:0] afe_track;
  logic [          7:0] afe_vga;
  logic [          7:0] afe_offset;

  rft_agc #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_track(fe_track),
      .fe_sample(fe_sample),
      .fe_flags(fe_flags),
      .fe_ofs_code(fe_ofs_code),
      .fe_event(fe_event),
      .fe_dropout_active(fe_dropout_active),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_agc_cfg(lregs_agc_cfg),
      .lregs_agc_loop(lregs_agc_loop),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_gain_load(pqual_gain_load),
      .pqual_gain(pqual_gain),
      .pqual_gerr_valid(pqual_gerr_valid),
      .pqual_gerr_track(pqual_gerr_track),
      .pqual_gerr(pqual_gerr),
      .agc_valid(agc_valid),
      .agc_track(agc_track),
      .agc_sample(agc_sample),
      .agc_flags(agc_flags),
      .agc_gain_state(agc_gain_state),
      .afe_valid(afe_valid),
      .afe_track(afe_track),
      .afe_vga(afe_vga),
      .afe_offset(afe_offset)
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
  int words_checked;
  int updates_checked;
  int mismatches;

  logic [31:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  task automatic drive_line();
    int fields;
    int at;
    fields = 0;
    for (int i = 0; i < STIM_FIELDS; i++) fields += $fscanf(stim_fd, "%h", stim[i]);
    if (fields != STIM_FIELDS) fail($sformatf("stim.txt line %0d is not parsed", cycle + 1));
    rst_n <= ~stim[0][0];
    fe_valid <= stim[1][0];
    fe_track <= stim[2][1:0];
    fe_sample <= stim[3][9:0];
    fe_flags <= stim[4][3:0];
    fe_ofs_code <= stim[5][7:0];
    fe_event <= {15'd0, stim[6][0]};
    fe_dropout_active <= stim[7][TPL-1:0];
    for (int t = 0; t < TPL; t++) begin
      lregs_trk_ctrl[t*REG_W+:REG_W] <= stim[8+t];
      lregs_agc_cfg[t*REG_W+:REG_W]  <= stim[8+TPL+t];
      lregs_agc_loop[t*REG_W+:REG_W] <= stim[8+2*TPL+t];
    end
    at = 8 + 3 * TPL;
    tdet_valid <= stim[at][0];
    tdet_track <= stim[at+1][1:0];
    tdet_y <= stim[at+2][7:0];
    tdet_s <= stim[at+3][9:0];
    tdet_flags <= stim[at+4][3:0];
    pqual_search <= stim[at+5][TPL-1:0];
    pqual_acq <= stim[at+6][TPL-1:0];
    pqual_gain_load <= stim[at+7][TPL-1:0];
    for (int t = 0; t < TPL; t++) pqual_gain[t*10+:10] <= stim[at+8+t][9:0];
    pqual_gerr_valid <= stim[at+8+TPL][0];
    pqual_gerr_track <= stim[at+9+TPL][1:0];
    pqual_gerr <= stim[at+10+TPL][10:0];
  endtask

  task automatic check_cycle();
    int fields;
    logic [31:0] expect_words[EXPECT_FIELDS];
    logic bad;
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", expect_words[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));
    bad = agc_valid !== expect_words[1][0] || afe_valid !== expect_words[5][0];
    if (expect_words[0][0]) begin
      bad = bad || agc_track !== expect_words[2][1:0] || agc_sample !== expect_words[3][9:0] ||
          agc_flags !== expect_words[4][3:0];
      if (expect_words[5][0]) begin
        bad = bad || afe_track !== expect_words[6][1:0] || afe_vga !== expect_words[7][7:0] ||
            afe_offset !== expect_words[8][7:0];
        updates_checked++;
      end
      for (int t = 0; t < TPL; t++) begin
        bad = bad || agc_gain_state[t*REG_W+:REG_W] !== expect_words[9+t];
      end
      words_checked++;
    end
    if (bad) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display("mismatch in cycle %0d: expected sample %0d afe %0d vga %0d state %h %h %h %h",
                 cycle, $signed(expect_words[3][9:0]), expect_words[5][0], expect_words[7][7:0],
                 expect_words[9], expect_words[10], expect_words[11], expect_words[12]);
        $display("                   seen     sample %0d afe %0d vga %0d state %h %h %h %h",
                 $signed(agc_sample), afe_valid, afe_vga, agc_gain_state[0+:REG_W],
                 agc_gain_state[REG_W+:REG_W], agc_gain_state[2*REG_W+:REG_W],
                 agc_gain_state[3*REG_W+:REG_W]);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    fe_valid = 1'b0;
    fe_track = '0;
    fe_sample = '0;
    fe_flags = '0;
    fe_ofs_code = '0;
    fe_event = '0;
    fe_dropout_active = '0;
    lregs_trk_ctrl = '0;
    lregs_agc_cfg = '0;
    lregs_agc_loop = '0;
    tdet_valid = 1'b0;
    tdet_track = '0;
    tdet_y = '0;
    tdet_s = '0;
    tdet_flags = '0;
    pqual_search = '0;
    pqual_acq = '0;
    pqual_gain_load = '0;
    pqual_gain = '0;
    pqual_gerr_valid = 1'b0;
    pqual_gerr_track = '0;
    pqual_gerr = '0;
    cycle = 0;
    words_checked = 0;
    updates_checked = 0;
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
    $display("checks: %0d cycles, %0d words, %0d bus updates, %0d mismatches", total_cycles,
             words_checked, updates_checked, mismatches);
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
