// Equalizer testbench, which replays a case folder and checks every cycle
`timescale 1ns / 1ps

module tb_eq #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int FIR_TAPS = 10
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int SLOTS = 4;
  localparam int REG_W = 32;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int MAX_REPORTS = 20;
  localparam int STIM_FIELDS = 22;
  localparam int EXPECT_FIELDS = 7;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic                 clk;
  logic                 rst_n;
  logic                 itr_valid;
  logic [          1:0] itr_track;
  logic [          9:0] itr_sample;
  logic [          3:0] itr_flags;
  logic                 tdet_valid;
  logic [          1:0] tdet_track;
  logic [          7:0] tdet_y;
  logic [          9:0] tdet_s;
  logic [          3:0] tdet_flags;
  logic [TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [TPL*REG_W-1:0] lregs_eq_cfg;
  logic                 lregs_ureg_req;
  logic                 lregs_ureg_write;
  logic [          1:0] lregs_ureg_track;
  logic [         11:0] lregs_ureg_addr;
  logic [         31:0] lregs_ureg_wdata;
  logic                 eq_reg_ack;
  logic [         31:0] eq_reg_rdata;
  logic                 eq_valid;
  logic [          1:0] eq_track;
  logic [          7:0] eq_y;
  logic [          3:0] eq_flags;

  rft_eq #(
      .TRACKS_PER_LANE(TPL),
      .FIR_TAPS(FIR_TAPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_eq_cfg(lregs_eq_cfg),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .eq_reg_ack(eq_reg_ack),
      .eq_reg_rdata(eq_reg_rdata),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags)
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
  int acks_checked;
  int mismatches;

  logic [31:0] stim[STIM_FIELDS];

  `include "rft_unit_case.svh"

  // reads the line of cycle `cycle` and drives it
  task automatic drive_line();
    int fields;
    fields = 0;
    for (int i = 0; i < STIM_FIELDS; i++) fields += $fscanf(stim_fd, "%h", stim[i]);
    if (fields != STIM_FIELDS) fail($sformatf("stim.txt line %0d is not parsed", cycle + 1));
    rst_n <= ~stim[0][0];
    itr_valid <= stim[1][0];
    itr_track <= 2'(cycle % SLOTS);
    itr_sample <= stim[2][9:0];
    itr_flags <= stim[3][3:0];
    tdet_valid <= stim[4][0];
    tdet_track <= stim[5][1:0];
    tdet_y <= stim[6][7:0];
    tdet_s <= stim[7][9:0];
    tdet_flags <= stim[8][3:0];
    lregs_ureg_req <= stim[9][0];
    lregs_ureg_write <= stim[10][0];
    lregs_ureg_track <= stim[11][1:0];
    lregs_ureg_addr <= stim[12][11:0];
    lregs_ureg_wdata <= stim[13];
    for (int t = 0; t < TPL; t++) begin
      lregs_trk_ctrl[t*REG_W+:REG_W] <= stim[14+t];
      lregs_eq_cfg[t*REG_W+:REG_W]   <= stim[18+t];
    end
  endtask

  // compares the outputs seen during cycle `cycle` with the model
  task automatic check_cycle();
    int fields;
    logic [31:0] want[EXPECT_FIELDS];
    logic bad;
    fields = 0;
    for (int i = 0; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", want[i]);
    if (fields != EXPECT_FIELDS) fail($sformatf("expect.txt line %0d is not parsed", cycle + 1));
    bad = eq_valid !== want[1][0] || eq_y !== want[3][7:0] || eq_flags !== want[4][3:0] ||
        eq_reg_ack !== want[5][0];
    if (want[0][0]) bad = bad || eq_track !== want[2][1:0];
    if (want[5][0]) bad = bad || eq_reg_rdata !== want[6];
    cycles_checked++;
    if (want[1][0]) words_checked++;
    if (want[5][0]) acks_checked++;
    if (bad) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display(
            "mismatch in cycle %0d: expected valid %0d track %0d y %0d flags %0d ack %0d data %h",
            cycle, want[1][0], want[2][1:0], $signed(want[3][7:0]), want[4][3:0], want[5][0],
            want[6]);
        $display("                   seen     valid %0d track %0d y %0d flags %0d ack %0d data %h",
                 eq_valid, eq_track, $signed(eq_y), eq_flags, eq_reg_ack, eq_reg_rdata);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    itr_valid = 1'b0;
    itr_track = '0;
    itr_sample = '0;
    itr_flags = '0;
    tdet_valid = 1'b0;
    tdet_track = '0;
    tdet_y = '0;
    tdet_s = '0;
    tdet_flags = '0;
    lregs_trk_ctrl = '0;
    lregs_eq_cfg = '0;
    lregs_ureg_req = 1'b0;
    lregs_ureg_write = 1'b0;
    lregs_ureg_track = '0;
    lregs_ureg_addr = '0;
    lregs_ureg_wdata = '0;
    cycle = 0;
    cycles_checked = 0;
    words_checked = 0;
    acks_checked = 0;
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
    $display("checks: %0d cycles, %0d words, %0d acks, %0d mismatches", cycles_checked,
             words_checked, acks_checked, mismatches);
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
