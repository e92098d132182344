// Tentative detector testbench, which replays a case folder and checks every cycle
`timescale 1ns / 1ps

module tb_tdet #(
    parameter int TRACKS_PER_LANE = 4
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int SLOTS = 4;
  localparam int REG_W = 32;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 5 + 2 * SLOTS;
  localparam int EXPECT_FIELDS = 7;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic                 clk;
  logic                 rst_n;
  logic                 eq_valid;
  logic [          1:0] eq_track;
  logic [          7:0] eq_y;
  logic [          3:0] eq_flags;
  logic [TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [TPL*REG_W-1:0] stat_target;
  logic                 tdet_valid;
  logic [          1:0] tdet_track;
  logic                 tdet_bit;
  logic [          7:0] tdet_y;
  logic [          9:0] tdet_s;
  logic [          3:0] tdet_flags;

  rft_tdet #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .stat_target(stat_target),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_bit(tdet_bit),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags)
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
  int freeze_checked;
  int mismatches;

  logic [31:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  task automatic drive_line();
    int fields;
    fields = 0;
    for (int i = 0; i < STIM_FIELDS; i++) fields += $fscanf(stim_fd, "%h", stim[i]);
    if (fields != STIM_FIELDS) fail($sformatf("stim.txt line %0d is not parsed", cycle + 1));
    rst_n <= ~stim[0][0];
    eq_valid <= stim[1][0];
    eq_track <= stim[2][1:0];
    eq_y <= stim[3][7:0];
    eq_flags <= stim[4][3:0];
    for (int t = 0; t < TPL; t++) begin
      lregs_trk_ctrl[t*REG_W+:REG_W] <= {31'd0, stim[5+t][0]};
      stat_target[t*REG_W+:REG_W] <= stim[5+SLOTS+t];
    end
  endtask

  task automatic check_cycle();
    int fields;
    logic [31:0] expect_words[EXPECT_FIELDS];
    logic bad;
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", expect_words[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));
    bad = tdet_valid !== expect_words[1][0];
    if (expect_words[0][0]) begin
      bad = bad || tdet_track !== expect_words[2][1:0] || tdet_bit !== expect_words[3][0] ||
          tdet_y !== expect_words[4][7:0] || tdet_s !== expect_words[5][9:0] ||
          tdet_flags !== expect_words[6][3:0];
    end
    if (expect_words[1][0]) words_checked++;
    if (expect_words[1][0] && expect_words[6][1]) freeze_checked++;
    if (bad) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display(
            "mismatch in cycle %0d: expected valid %0d track %0d bit %0d y %0d s %0d flags %h",
            cycle, expect_words[1][0], expect_words[2][1:0], expect_words[3][0],
            $signed(expect_words[4][7:0]), $signed(expect_words[5][9:0]), expect_words[6][3:0]);
        $display("                   seen     valid %0d track %0d bit %0d y %0d s %0d flags %h",
                 tdet_valid, tdet_track, tdet_bit, $signed(tdet_y), $signed(tdet_s), tdet_flags);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    eq_valid = 1'b0;
    eq_track = '0;
    eq_y = '0;
    eq_flags = '0;
    lregs_trk_ctrl = '0;
    stat_target = '0;
    cycle = 0;
    words_checked = 0;
    freeze_checked = 0;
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
    $display("checks: %0d cycles, %0d words, %0d frozen words, %0d mismatches", total_cycles,
             words_checked, freeze_checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d cycles differ from the model", mismatches));
    if (words_checked == 0) fail("no output word was checked");
    if (freeze_checked == 0) fail("no frozen word was checked");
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
