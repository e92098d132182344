// Unit testbench of the detector, checked cycle by cycle against the model
`timescale 1ns / 1ps

module tb_sova #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int DUT_BACK = 0
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam real ClockPeriod = 3.0;
  localparam int ResetCycles = 5;
  localparam int ExtraCycles = 200;
  localparam int MaxReported = 20;
  localparam int MinDecisions = 1000;
  localparam int AckLimit = 8;

  // The detector input is 13 cycles behind the front end, so it carries slot
  // 3 in the first cycle after reset, and the back half's input 8 cycles
  // later does too.
  localparam logic [1:0] FirstSlot = 2'd3;

  // register codes of regs.txt
  localparam int RegTrkCtrl = 0;
  localparam int RegDetCfg = 1;
  localparam int RegDetTarget = 2;

  typedef struct packed {
    logic       valid;
    logic [1:0] track;
    logic [7:0] y;
    logic [3:0] flags;
  } eq_word_t;

  typedef struct packed {
    logic        valid;
    logic [1:0]  track;
    logic [15:0] dec;
    logic [63:0] delta;
    logic [7:0]  y;
    logic [3:0]  flags;
    logic [3:0]  best;
    logic        restart;
  } acs_word_t;

  typedef struct packed {
    logic       valid;
    logic       track_known;
    logic [1:0] track;
    logic       bit_value;
    logic [3:0] rel;
    logic [7:0] y;
    logic [3:0] flags;
  } out_word_t;

  typedef struct {
    int          cycle;
    int          slot;
    int          code;
    logic [31:0] value;
  } reg_change_t;

  typedef struct {
    int          cycle;
    logic        write;
    logic [1:0]  track;
    logic [11:0] addr;
    logic [31:0] wdata;
  } bus_request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = ~clk;

  // detector input
  logic eq_valid;
  logic [1:0] eq_track;
  logic [7:0] eq_y;
  logic [3:0] eq_flags;

  // ACS word for the back-half test
  logic acs_valid;
  logic [1:0] acs_track;
  logic [15:0] acs_dec;
  logic [63:0] acs_delta;
  logic [7:0] acs_y;
  logic [3:0] acs_flags;
  logic [3:0] acs_best;
  logic acs_restart;

  // registers and unit register bus
  logic [TPL*32-1:0] lregs_trk_ctrl;
  logic [TPL*32-1:0] lregs_det_cfg;
  logic [TPL*32-1:0] lregs_det_target;
  logic [TPL-1:0] lregs_ctx_reset;
  logic lregs_ureg_req;
  logic lregs_ureg_write;
  logic [1:0] lregs_ureg_track;
  logic [11:0] lregs_ureg_addr;
  logic [31:0] lregs_ureg_wdata;
  logic sova_reg_ack;
  logic [31:0] sova_reg_rdata;

  // decisions
  logic sova_valid;
  logic [1:0] sova_track;
  logic sova_bit;
  logic [3:0] sova_rel;
  logic [7:0] sova_y;
  logic [3:0] sova_flags;

  generate
    if (DUT_BACK != 0) begin : g_back
      rft_sova_back #(
          .TRACKS_PER_LANE(TRACKS_PER_LANE)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .acs_valid(acs_valid),
          .acs_track(acs_track),
          .acs_dec(acs_dec),
          .acs_delta(acs_delta),
          .acs_y(acs_y),
          .acs_flags(acs_flags),
          .acs_best(acs_best),
          .acs_restart(acs_restart),
          .sova_valid(sova_valid),
          .sova_track(sova_track),
          .sova_bit(sova_bit),
          .sova_rel(sova_rel),
          .sova_y(sova_y),
          .sova_flags(sova_flags)
      );

      // The back half has no register bus, and the model's ACS words
      // already carry the parameters.
      assign sova_reg_ack   = 1'b0;
      assign sova_reg_rdata = 32'd0;
    end else begin : g_full
      rft_sova #(
          .TRACKS_PER_LANE(TRACKS_PER_LANE)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .eq_valid(eq_valid),
          .eq_track(eq_track),
          .eq_y(eq_y),
          .eq_flags(eq_flags),
          .lregs_trk_ctrl(lregs_trk_ctrl),
          .lregs_det_cfg(lregs_det_cfg),
          .lregs_det_target(lregs_det_target),
          .lregs_ctx_reset(lregs_ctx_reset),
          .lregs_ureg_req(lregs_ureg_req),
          .lregs_ureg_write(lregs_ureg_write),
          .lregs_ureg_track(lregs_ureg_track),
          .lregs_ureg_addr(lregs_ureg_addr),
          .lregs_ureg_wdata(lregs_ureg_wdata),
          .sova_reg_ack(sova_reg_ack),
          .sova_reg_rdata(sova_reg_rdata),
          .stat_ps_we(1'b0),
          .stat_ps_track(2'd0),
          .stat_ps_ctx(4'd0),
          .stat_ps_p1(8'd0),
          .stat_ps_p2(8'd0),
          .stat_ps_add(8'd0),
          .stat_ps_weight(8'd0),
          .stat_ps_tb0(10'd0),
          .stat_ps_tb1(10'd0),
          .stat_rd_ctx(4'd0),
          .pstore_stat_p1(),
          .pstore_stat_p2(),
          .pstore_stat_add(),
          .pstore_stat_weight(),
          .pstore_stat_tb0(),
          .pstore_stat_tb1(),
          .sova_valid(sova_valid),
          .sova_track(sova_track),
          .sova_bit(sova_bit),
          .sova_rel(sova_rel),
          .sova_y(sova_y),
          .sova_flags(sova_flags)
      );
    end
  endgenerate

  // stimulus and expected words
  eq_word_t eq_words[$];
  acs_word_t acs_words[$];
  out_word_t expected[$];
  reg_change_t changes[$];
  bus_request_t requests[$];
  int scenario_tracks;
  int back_only;
  int cycles;
  string folder;
  string scenario;

  int checks = 0;
  int errors = 0;
  int decisions = 0;
  int weak_decisions = 0;
  int flagged_decisions = 0;
  int decisions_per_track[4];

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({folder, "/", name}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/%s", folder, name);
      $finish;
    end
    return fd;
  endfunction

  task automatic read_files();
    int fd;
    int fields;
    logic [63:0] word[8];
    string track_text;
    int number[3];

    fd = open_file("meta.txt");
    fields = $fscanf(fd, "%s %d %d %d\n", scenario, scenario_tracks, cycles, back_only);
    $fclose(fd);
    if (back_only != 0 && DUT_BACK == 0) begin
      $display("TEST FAILED: %s holds ACS words only, for the back-half test", folder);
      $finish;
    end
    if (fields != 4 || scenario_tracks != TPL) begin
      $display("TEST FAILED: %s is for %0d tracks per lane, the testbench has %0d", folder,
               scenario_tracks, TPL);
      $finish;
    end

    fd = open_file("eq.txt");
    while ($fscanf(
        fd, "%h %h %h %h\n", word[0], word[1], word[2], word[3]
    ) == 4) begin
      eq_words.push_back('{word[0][0], word[1][1:0], word[2][7:0], word[3][2:0]});
    end
    $fclose(fd);

    fd = open_file("acs.txt");
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h\n",
        word[0],
        word[1],
        word[2],
        word[3],
        word[4],
        word[5],
        word[6],
        word[7]
    ) == 8) begin
      acs_words.push_back('{word[0][0], word[1][1:0], word[2][15:0], word[3], word[4][7:0],
                          word[5][2:0], word[6][3:0], word[7][0]});
    end
    $fclose(fd);

    fd = open_file("expect.txt");
    while ($fscanf(
        fd, "%h %s %h %h %h %h\n", word[0], track_text, word[2], word[3], word[4], word[5]
    ) == 6) begin
      word[1] = 64'(track_text.atoi());
      expected.push_back('{word[0][0], track_text != "x", word[1][1:0], word[2][0], word[3][3:0],
                         word[4][7:0], word[5][2:0]});
    end
    $fclose(fd);

    fd = open_file("regs.txt");
    while ($fscanf(
        fd, "%d %d %d %h\n", number[0], number[1], number[2], word[0]
    ) == 4) begin
      changes.push_back('{number[0], number[1], number[2], word[0][31:0]});
    end
    $fclose(fd);

    fd = open_file("ureg.txt");
    while ($fscanf(
        fd, "%d %h %h %h %h\n", number[0], word[0], word[1], word[2], word[3]
    ) == 5) begin
      requests.push_back('{number[0], word[0][0], word[1][1:0], word[2][11:0], word[3][31:0]});
    end
    $fclose(fd);

    if (eq_words.size() != cycles || acs_words.size() < cycles || expected.size() < cycles) begin
      $display("TEST FAILED: %s holds %0d, %0d and %0d words for %0d cycles", folder,
               eq_words.size(), acs_words.size(), expected.size(), cycles);
      $finish;
    end
  endtask

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReported) $display("ERROR %s", text);
  endfunction

  // one output word against the model
  task automatic check_output(int cycle);
    out_word_t want;
    want = expected[cycle];
    checks++;
    if (sova_valid !== want.valid) begin
      report($sformatf("cycle %0d: sova_valid %b, model %b", cycle, sova_valid, want.valid));
      return;
    end
    if (want.track_known) begin
      checks++;
      if (sova_track !== want.track) begin
        report($sformatf("cycle %0d: sova_track %0d, model %0d", cycle, sova_track, want.track));
      end
    end
    if (want.valid) begin
      checks++;
      decisions++;
      decisions_per_track[want.track]++;
      if (want.rel != 4'hF) weak_decisions++;
      if (want.flags != 3'd0) flagged_decisions++;
      if ({sova_bit, sova_rel, sova_y, sova_flags} !== {want.bit_value, want.rel, want.y, want.flags})
      begin
        report($sformatf(
               "cycle %0d track %0d: bit %b rel %0d y %h flags %b, model bit %b rel %0d y %h flags %b",
               cycle,
               want.track,
               sova_bit,
               sova_rel,
               sova_y,
               sova_flags,
               want.bit_value,
               want.rel,
               want.y,
               want.flags
               ));
      end
    end
  endtask

  // register images and bus requests that take effect in this cycle
  int change_index = 0;
  int request_index = 0;
  int requests_open = 0;
  int request_age = 0;
  int acks = 0;

  task automatic drive_inputs(int cycle);
    while (change_index < changes.size() && changes[change_index].cycle <= cycle) begin
      case (changes[change_index].code)
        RegTrkCtrl: lregs_trk_ctrl[changes[change_index].slot*32+:32] = changes[change_index].value;
        RegDetCfg: lregs_det_cfg[changes[change_index].slot*32+:32] = changes[change_index].value;
        RegDetTarget:
        lregs_det_target[changes[change_index].slot*32+:32] = changes[change_index].value;
        default:
        report($sformatf("regs.txt: unknown register code %0d", changes[change_index].code));
      endcase
      change_index++;
    end

    lregs_ureg_req = 1'b0;
    if (DUT_BACK == 0 && request_index < requests.size() && requests[request_index].cycle == cycle)
    begin
      if (requests_open != 0) begin
        report($sformatf("cycle %0d: a unit bus request is still open", cycle));
      end
      lregs_ureg_req   = 1'b1;
      lregs_ureg_write = requests[request_index].write;
      lregs_ureg_track = requests[request_index].track;
      lregs_ureg_addr  = requests[request_index].addr;
      lregs_ureg_wdata = requests[request_index].wdata;
      request_index++;
    end

    eq_valid = eq_words[cycle].valid;
    eq_track = eq_words[cycle].track;
    eq_y = eq_words[cycle].y;
    eq_flags = eq_words[cycle].flags;
    {acs_valid, acs_track, acs_dec, acs_delta, acs_y, acs_flags, acs_best, acs_restart} =
        acs_words[cycle];
  endtask

  // acknowledge of the unit register bus, seen in the cycle it is driven
  task automatic check_bus(int cycle);
    if (lregs_ureg_req) begin
      requests_open++;
      request_age = 0;
    end
    if (sova_reg_ack === 1'b1) begin
      acks++;
      checks++;
      if (requests_open == 0) report($sformatf("cycle %0d: acknowledge without a request", cycle));
      else requests_open--;
    end
    if (requests_open != 0) begin
      request_age++;
      if (request_age > AckLimit) begin
        report($sformatf("cycle %0d: no acknowledge within %0d cycles", cycle, AckLimit));
        requests_open = 0;
      end
    end
  endtask

  // watchdog
  int watchdog_limit = 0;

  initial begin
    wait (watchdog_limit > 0);
    repeat (watchdog_limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog_limit);
    $finish;
  end

  initial begin
    if (!$value$plusargs("casedir=%s", folder)) begin
      $display("TEST FAILED: no +casedir");
      $finish;
    end
    read_files();
    watchdog_limit = cycles + ResetCycles + ExtraCycles;

    lregs_trk_ctrl = '0;
    lregs_det_cfg = '0;
    lregs_det_target = '0;
    lregs_ctx_reset = '0;
    lregs_ureg_req = 1'b0;
    lregs_ureg_write = 1'b0;
    lregs_ureg_track = 2'd0;
    lregs_ureg_addr = 12'd0;
    lregs_ureg_wdata = 32'd0;
    eq_valid = 1'b0;
    eq_track = 2'd0;
    eq_y = 8'd0;
    eq_flags = 3'd0;
    {acs_valid, acs_track, acs_dec, acs_delta, acs_y, acs_flags, acs_best} = '0;
    acs_restart = 1'b1;

    // Reset is released in the middle of an idle cycle that carries the
    // first slot, and the scenario's cycle 0 follows it. From then on every
    // input is set, and every output read, at the falling edge inside its
    // cycle.
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    eq_track = FirstSlot;
    acs_track = FirstSlot;
    @(negedge clk);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      check_output(cycle);
      check_bus(cycle);
      drive_inputs(cycle);
      @(negedge clk);
    end

    if (DUT_BACK == 0 && (request_index != requests.size() || requests_open != 0)) begin
      report($sformatf(
             "%0d of %0d unit bus requests sent, %0d unanswered",
             request_index,
             requests.size(),
             requests_open
             ));
    end
    if (decisions < MinDecisions || weak_decisions == 0) begin
      report(
          $sformatf(
          "only %0d decisions, %0d below full reliability, were compared", decisions, weak_decisions
          ));
    end
    for (int track = 0; track < TPL; track++) begin
      if (decisions_per_track[track] == 0) report($sformatf("track %0d made no decision", track));
    end

    $display("tb_sova %s: %0d checks, %0d decisions (%0d below 15, %0d flagged), %0d acknowledges",
             scenario, checks, decisions, weak_decisions, flagged_decisions, acks);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
