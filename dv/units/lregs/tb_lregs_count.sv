// Counter ring testbench: random events, reads and clears against a model
// that counts the events of each read's window from their history
`timescale 1ns / 1ps

module tb_lregs_count #(
    parameter int TRACKS_PER_LANE = 4
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int CODES = 16;
  localparam int CYCLES = 20000;
  localparam int MAX_COUNT = 255;
  localparam real HALF_PERIOD = 1.5;

  logic                 clk;
  logic                 rst_n;
  logic [TPL*CODES-1:0] cnt_event;
  logic                 cnt_clear;
  logic [          1:0] cnt_clear_track;
  logic [          3:0] cnt_clear_code;
  logic                 cnt_rd_req;
  logic [          1:0] cnt_rd_track;
  logic [          3:0] cnt_rd_code;
  logic                 cnt_rd_ack;
  logic [          7:0] cnt_rdata;

  rft_lregs_count #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_event(cnt_event),
      .cnt_clear(cnt_clear),
      .cnt_clear_track(cnt_clear_track),
      .cnt_clear_code(cnt_clear_code),
      .cnt_rd_req(cnt_rd_req),
      .cnt_rd_track(cnt_rd_track),
      .cnt_rd_code(cnt_rd_code),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rdata(cnt_rdata)
  );

  // history of the stimulus, by cycle
  int event_cycles  [TPL][CODES][$];
  int clear_cycles  [TPL][CODES][$];
  int cycle;
  int reads_checked;
  int errors;
  int saturated;
  int busy_until;
  int read_cycle;
  int read_track;
  int read_code;
  bit read_open;
  int heavy_track;
  int heavy_code;
  bit heavy_cleared;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // the ring serves slot c mod 4 in cycle c
  function automatic int visit_at_or_after(int at, int track);
    int visit = at;
    while (visit % 4 != track) visit++;
    return visit;
  endfunction

  function automatic int expected(int track, int code, int request);
    int visit = visit_at_or_after(request, track);
    int low = -1;
    int count = 0;
    foreach (clear_cycles[track][code][i]) begin
      if (clear_cycles[track][code][i] <= visit) begin
        low = visit_at_or_after(clear_cycles[track][code][i], track) - 4;
      end
    end
    foreach (event_cycles[track][code][i]) begin
      if (event_cycles[track][code][i] > low && event_cycles[track][code][i] <= visit) count++;
    end
    return (count > MAX_COUNT) ? MAX_COUNT : count;
  endfunction

  // Stimulus of cycle c, driven at its falling edge. A code of a track fires
  // at most once per frame, at a random cycle of the frame, and one pair
  // fires in every frame so that it saturates.
  always @(negedge clk) begin
    if (rst_n) begin
      cnt_event  <= '0;
      cnt_clear  <= 1'b0;
      cnt_rd_req <= 1'b0;
      for (int t = 0; t < TPL; t++) begin
        for (int e = 0; e < CODES; e++) begin
          automatic int window_start = visit_at_or_after(cycle, t) - 3;
          automatic int chance = (t == heavy_track && e == heavy_code) ? 100 : 12;
          automatic bit fired = 0;
          foreach (event_cycles[t][e][i]) begin
            if (event_cycles[t][e][i] >= window_start) fired = 1;
          end
          if (!fired && ($urandom_range(
                  99
              ) < chance / 4 || (chance == 100 && cycle % 4 == t))) begin
            cnt_event[CODES*t+e] <= 1'b1;
            event_cycles[t][e].push_back(cycle);
          end
        end
      end
      if (cycle >= busy_until && cycle < CYCLES - 20) begin
        automatic int track = $urandom_range(TPL - 1);
        automatic int code = $urandom_range(CODES - 1);
        automatic bit clear = $urandom_range(99) < 25;

        // The saturating pair is read often and cleared once, in the middle.
        if (cycle % 3 == 0) begin
          track = heavy_track;
          code  = heavy_code;
          clear = 0;
        end else if (track == heavy_track && code == heavy_code) begin
          code = (code + 1) % CODES;
        end
        if (cycle >= CYCLES / 2 && !heavy_cleared) begin
          track = heavy_track;
          code = heavy_code;
          clear = 1;
          heavy_cleared = 1;
        end

        if (clear) begin
          cnt_clear <= 1'b1;
          cnt_clear_track <= 2'(track);
          cnt_clear_code <= 4'(code);
          clear_cycles[track][code].push_back(cycle);
          busy_until = cycle + 4;
        end else begin
          cnt_rd_req   <= 1'b1;
          cnt_rd_track <= 2'(track);
          cnt_rd_code  <= 4'(code);
          read_cycle = cycle;
          read_track = track;
          read_code  = code;
          read_open  = 1;
          busy_until = cycle + 8;
        end
      end
    end
  end

  // answers, checked at the edge that ends their cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_rd_ack) begin
        automatic int want = expected(read_track, read_code, read_cycle);
        if (!read_open) begin
          $error("read answer without a read");
          errors++;
        end else if (cnt_rdata != 8'(want)) begin
          $error("cycle %0d: count of track %0d code %0d read in cycle %0d is %0d, expected %0d",
                 cycle, read_track, read_code, read_cycle, cnt_rdata, want);
          errors++;
        end else if (cycle > visit_at_or_after(read_cycle, read_track) + 1) begin
          $error("read of cycle %0d answered late, in cycle %0d", read_cycle, cycle);
          errors++;
        end
        if (want == MAX_COUNT) saturated++;
        read_open = 0;
        reads_checked++;
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    cnt_event = '0;
    cnt_clear = 1'b0;
    cnt_clear_track = '0;
    cnt_clear_code = '0;
    cnt_rd_req = 1'b0;
    cnt_rd_track = '0;
    cnt_rd_code = '0;
    cycle = 0;
    reads_checked = 0;
    errors = 0;
    saturated = 0;
    busy_until = 2;
    read_open = 0;
    heavy_track = $urandom_range(TPL - 1);
    heavy_code = $urandom_range(CODES - 1);
    heavy_cleared = 0;
    repeat (3) @(posedge clk);
    #(0.1);
    rst_n = 1'b1;
    while (cycle < CYCLES) @(posedge clk);
    if (reads_checked < 1000 || saturated == 0) begin
      $error("only %0d reads, %0d of them saturated", reads_checked, saturated);
      errors++;
    end
    if (errors == 0)
      $display("TEST PASSED: %0d reads checked, %0d saturated", reads_checked, saturated);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
