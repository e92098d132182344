// Unit testbench of the post-processor, checked cycle by cycle against the model
`timescale 1ns / 1ps

module tb_ppp;

  localparam int TPL = 4;
  localparam real ClockPeriod = 3.0;
  localparam int ResetCycles = 5;
  localparam int ExtraCycles = 100;
  localparam int MaxReported = 20;
  localparam int NumEvents = 8;
  localparam int NumRegs = 2 * TPL + 1 + NumEvents;
  localparam int Latency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = ~clk;

  // framing word
  logic frm_dec_valid;
  logic frm_valid;
  logic [1:0] frm_track;
  logic frm_bit;
  logic [7:0] frm_y;
  logic [3:0] frm_rel;
  logic [3:0] frm_flags;
  logic [3:0] frm_dec_flags;
  logic [5:0] frm_bitpos;
  logic [11:0] frm_row;
  logic [2:0] frm_seg_flags;
  logic [1:0] frm_parity;

  // registers
  logic [TPL*32-1:0] stat_target;
  logic [TPL*32-1:0] lregs_trk_ctrl;
  logic [31:0] ppp_cfg;
  logic [NumEvents*32-1:0] ppp_event_list;

  // output
  logic ppp_valid;
  logic [1:0] ppp_track;
  logic ppp_bit;
  logic [3:0] ppp_rel;
  logic [3:0] ppp_flags;
  logic [5:0] ppp_bitpos;
  logic [11:0] ppp_row;
  logic [2:0] ppp_seg_flags;
  logic [1:0] ppp_parity;
  logic [TPL-1:0] ppp_active;
  logic [15:0] ppp_event;
  logic [1:0] ppp_event_track;

  rft_ppp #(
      .TRACKS_PER_LANE(TPL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .frm_dec_valid(frm_dec_valid),
      .frm_valid(frm_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_y(frm_y),
      .frm_rel(frm_rel),
      .frm_flags(frm_flags),
      .frm_dec_flags(frm_dec_flags),
      .frm_bitpos(frm_bitpos),
      .frm_row(frm_row),
      .frm_seg_flags(frm_seg_flags),
      .frm_parity(frm_parity),
      .stat_target(stat_target),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .ppp_cfg(ppp_cfg),
      .ppp_event_list(ppp_event_list),
      .ppp_valid(ppp_valid),
      .ppp_track(ppp_track),
      .ppp_bit(ppp_bit),
      .ppp_rel(ppp_rel),
      .ppp_flags(ppp_flags),
      .ppp_bitpos(ppp_bitpos),
      .ppp_row(ppp_row),
      .ppp_seg_flags(ppp_seg_flags),
      .ppp_parity(ppp_parity),
      .ppp_active(ppp_active),
      .ppp_event(ppp_event),
      .ppp_event_track(ppp_event_track)
  );

  typedef struct packed {
    logic        dec;
    logic        cw;
    logic        bit_value;
    logic [7:0]  y;
    logic [3:0]  rel;
    logic [3:0]  flags;
    logic [3:0]  dec_flags;
    logic [5:0]  bitpos;
    logic [11:0] row;
    logic [2:0]  seg_flags;
    logic [1:0]  parity;
  } in_word_t;

  typedef struct packed {
    logic        valid;
    logic        bit_value;
    logic [3:0]  rel;
    logic [3:0]  flags;
    logic [5:0]  bitpos;
    logic [11:0] row;
    logic [2:0]  seg_flags;
    logic [1:0]  parity;
    logic [15:0] event_bits;
  } out_word_t;

  string folder;
  string scenario;
  int cycles;
  int scenario_tracks;
  in_word_t stim[];
  out_word_t expect_words[];
  logic [31:0] regs[NumRegs];

  int errors = 0;
  int checks = 0;
  int words = 0;
  int corrected = 0;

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
    int value  [11];

    fd = open_file("meta.txt");
    fields = $fscanf(fd, "%s %d %d\n", scenario, scenario_tracks, cycles);
    $fclose(fd);
    if (fields != 3 || scenario_tracks != TPL) begin
      $display("TEST FAILED: %s/meta.txt is not a %0d-track scenario", folder, TPL);
      $finish;
    end

    fd = open_file("regs.txt");
    for (int i = 0; i < NumRegs; i++) begin
      if ($fscanf(fd, "%h\n", regs[i]) != 1) begin
        $display("TEST FAILED: regs.txt ends at line %0d", i);
        $finish;
      end
    end
    $fclose(fd);

    stim = new[cycles];
    fd   = open_file("stim.txt");
    for (int c = 0; c < cycles; c++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h\n",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10]
      );
      if (fields != 11) begin
        $display("TEST FAILED: stim.txt line %0d", c + 1);
        $finish;
      end
      stim[c] = '{
          1'(value[0]),
          1'(value[1]),
          1'(value[2]),
          8'(value[3]),
          4'(value[4]),
          4'(value[5]),
          4'(value[6]),
          6'(value[7]),
          12'(value[8]),
          3'(value[9]),
          2'(value[10])
      };
    end
    $fclose(fd);

    expect_words = new[cycles];
    fd = open_file("expect.txt");
    for (int c = 0; c < cycles; c++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8]
      );
      if (fields != 9) begin
        $display("TEST FAILED: expect.txt line %0d", c + 1);
        $finish;
      end
      expect_words[c] = '{
          1'(value[0]),
          1'(value[1]),
          4'(value[2]),
          4'(value[3]),
          6'(value[4]),
          12'(value[5]),
          3'(value[6]),
          2'(value[7]),
          16'(value[8])
      };
    end
    $fclose(fd);
  endtask

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReported) $display("ERROR %s", text);
  endfunction

  task automatic check_output(int cycle);
    out_word_t got;
    out_word_t want;
    want = expect_words[cycle];
    got = '{
        ppp_valid,
        ppp_bit,
        ppp_rel,
        ppp_flags,
        ppp_bitpos,
        ppp_row,
        ppp_seg_flags,
        ppp_parity,
        ppp_event
    };
    checks++;
    if (got !== want) begin
      report($sformatf("cycle %0d: got %p, model %p", cycle, got, want));
    end
    if (cycle >= Latency && (ppp_track !== 2'(cycle % 4) || ppp_event_track !== 2'(cycle % 4))) begin
      report($sformatf(
             "cycle %0d: output slot %0d, event slot %0d", cycle, ppp_track, ppp_event_track));
    end
    if (want.valid) begin
      words++;
      if (want.event_bits[11]) corrected++;
      if (!ppp_active[cycle%4]) report($sformatf("cycle %0d: track held but not active", cycle));
    end
  endtask

  task automatic drive_inputs(int cycle);
    in_word_t word;
    word = stim[cycle];
    frm_track = 2'(cycle % 4);
    frm_dec_valid = word.dec;
    frm_valid = word.cw;
    frm_bit = word.bit_value;
    frm_y = word.y;
    frm_rel = word.cw ? word.rel : 4'd0;
    frm_flags = word.flags;
    frm_dec_flags = word.dec_flags;
    frm_bitpos = word.bitpos;
    frm_row = word.row;
    frm_seg_flags = word.seg_flags;
    frm_parity = word.parity;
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

    for (int t = 0; t < TPL; t++) begin
      lregs_trk_ctrl[t*32+:32] = regs[t];
      stat_target[t*32+:32] = regs[TPL+t];
    end
    ppp_cfg = regs[2*TPL];
    for (int e = 0; e < NumEvents; e++) ppp_event_list[e*32+:32] = regs[2*TPL+1+e];
    drive_inputs(0);
    frm_dec_valid = 1'b0;
    frm_valid = 1'b0;

    // Inputs are set, and outputs read, at the falling edge inside a cycle.
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      check_output(cycle);
      drive_inputs(cycle);
      @(negedge clk);
    end

    if (words == 0 || corrected == 0) begin
      report($sformatf("only %0d codeword bits and %0d corrections compared", words, corrected));
    end
    $display("tb_ppp %s: %0d checks, %0d codeword bits, %0d corrected codewords", scenario, checks,
             words, corrected);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
