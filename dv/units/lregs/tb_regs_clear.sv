// Register port testbench: refused blocks at one lane, clears of the status
// bits and counters aimed at the cycles of their events, and the minimum low
// phase of the applied ENABLE
`timescale 1ns / 1ps

module tb_regs_clear #(
    parameter int TRACKS_PER_LANE = 4
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"

  localparam int TPL = TRACKS_PER_LANE;
  localparam int FIR_TAPS = 10;
  localparam real HALF_PERIOD = 1.5;
  localparam int SATURATE_EVENTS = 260;
  localparam int GLOBAL_COUNT_MAX = 65535;
  localparam int READY_LIMIT = 64;
  localparam int ENABLE_LOW_MIN = 32;
  localparam int LONG_LOW = 50;

  logic              clk;
  logic              rst_n;
  logic [      17:0] paddr;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      31:0] pwdata;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;
  logic              out_overflow;
  logic [      15:0] fe_event;
  logic [       1:0] fe_event_track;

  logic              lreg_req;
  logic              lreg_write;
  logic [       1:0] lreg_track;
  logic [      11:0] lreg_addr;
  logic [      31:0] lreg_wdata;
  logic              lreg_ack;
  logic [      31:0] lreg_rdata;
  logic              lreg_err;
  logic              lreg_irq;
  logic [TPL*32-1:0] trk_ctrl_applied;

  // The servo block is not built here: its bus answers every request in the
  // next cycle with an error, as its register block does for an unknown
  // offset.
  logic              sreg_req;
  logic              sreg_ack;

  rft_ctrl #(
      .NUM_LANES(1),
      .TRACKS_PER_LANE(TPL),
      .FIR_TAPS(FIR_TAPS)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ctrl_lreg_req(lreg_req),
      .ctrl_lreg_write(lreg_write),
      .ctrl_lreg_track(lreg_track),
      .ctrl_lreg_addr(lreg_addr),
      .ctrl_lreg_wdata(lreg_wdata),
      .lane_lreg_ack(lreg_ack),
      .lane_lreg_rdata(lreg_rdata),
      .lane_lreg_err(lreg_err),
      .lane_lreg_irq(lreg_irq),
      .ctrl_sreg_req(sreg_req),
      .servo_sreg_ack(sreg_ack),
      .servo_sreg_rdata(32'h0),
      .servo_sreg_err(1'b1),
      .servo_irq(1'b0),
      .ctrl_out_cfg(),
      .out_overflow(out_overflow),
      .ctrl_ppp_cfg(),
      .ctrl_ppp_event_list(),
      .irq(irq)
  );

  rft_lregs #(
      .TRACKS_PER_LANE(TPL),
      .FIR_TAPS(FIR_TAPS)
  ) u_lregs (
      .clk(clk),
      .rst_n(rst_n),
      .lreg_req(lreg_req),
      .lreg_write(lreg_write),
      .lreg_track(lreg_track),
      .lreg_addr(lreg_addr),
      .lreg_wdata(lreg_wdata),
      .lreg_ack(lreg_ack),
      .lreg_rdata(lreg_rdata),
      .lreg_err(lreg_err),
      .lreg_irq(lreg_irq),
      .lregs_ureg_req(),
      .lregs_ureg_write(),
      .lregs_ureg_track(),
      .lregs_ureg_addr(),
      .lregs_ureg_wdata(),
      .eq_reg_ack(1'b0),
      .eq_reg_rdata(32'h0),
      .sova_reg_ack(1'b0),
      .sova_reg_rdata(32'h0),
      .lregs_trk_ctrl(trk_ctrl_applied),
      .lregs_bit_period(),
      .lregs_start_phase(),
      .lregs_fe_dc(),
      .lregs_fe_asym(),
      .lregs_fe_ta(),
      .lregs_fe_dropout(),
      .lregs_agc_cfg(),
      .lregs_agc_loop(),
      .lregs_itr_loop(),
      .lregs_itr_slip(),
      .lregs_eq_cfg(),
      .lregs_det_cfg(),
      .lregs_det_target(),
      .lregs_stat_cfg(),
      .lregs_sync_pattern(),
      .lregs_sync_cfg(),
      .lregs_resync_pattern(),
      .lregs_resync_cfg(),
      .lregs_sector_cfg(),
      .lregs_sector_cfg2(),
      .lregs_pre_cfg(),
      .lregs_pre_search(),
      .lregs_wr_cfg(),
      .lregs_wr_period(),
      .lregs_enable(),
      .lregs_phase_load(),
      .lregs_phase_step_valid(),
      .lregs_phase_step(),
      .lregs_sector_arm(),
      .lregs_ctx_reset(),
      .fe_event(fe_event),
      .fe_event_track(fe_event_track),
      .fe_ta_active('0),
      .fe_dropout_active('0),
      .itr_event(16'h0),
      .itr_event_track(2'd0),
      .frm_event(16'h0),
      .frm_event_track(2'd0),
      .frm_status('0),
      .out_event(16'h0),
      .out_event_track(2'd0),
      .ppp_event(16'h0),
      .ppp_event_track(2'd0),
      .stat_event(16'h0),
      .stat_event_track(2'd0),
      .wfmt_event(16'h0),
      .wfmt_event_track(2'd0),
      .pqual_acq('0),
      .pqual_lock('0),
      .pqual_tone_miss('0),
      .itr_freq_state('0),
      .agc_gain_state('0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sreg_ack <= 1'b0;
    else sreg_ack <= sreg_req;
  end

  int errors;
  int checks;

  // length of the last low phase of the applied ENABLE of each track
  int low_run [TPL];
  int low_last[TPL];
  always @(posedge clk) begin
    for (int t = 0; t < TPL; t++) begin
      if (!rst_n) begin
        low_run[t]  <= 0;
        low_last[t] <= 0;
      end else if (!trk_ctrl_applied[t*32+F_CTRL_ENABLE]) begin
        low_run[t] <= low_run[t] + 1;
      end else if (low_run[t] != 0) begin
        low_last[t] <= low_run[t];
        low_run[t]  <= 0;
      end
    end
  end
  int cycle;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [17:0] track_addr(int track, logic [11:0] offset);
    return {4'd0, 2'(track), offset};
  endfunction

  function automatic logic [17:0] global_addr(logic [11:0] offset);
    return {4'(BLOCK_GLOBAL), 2'd0, offset};
  endfunction

  // One transfer whose setup phase is the next cycle. Returns the cycle of
  // pready counted from the setup phase, the read data and the error.
  task automatic apb(input bit is_write, input logic [17:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error, output int latency);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = addr;
    pwdata = data;
    latency = 0;
    @(negedge clk);
    penable = 1'b1;
    latency = 1;
    while (!pready) begin
      @(negedge clk);
      latency++;
      if (latency > READY_LIMIT) begin
        $error("no pready for %05h within %0d cycles", addr, READY_LIMIT);
        $display("TEST FAILED: transfer hung");
        $finish;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #(0.1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    int latency;
    apb(1'b1, addr, data, rdata, error, latency);
    check(!error, $sformatf("write of %05h refused", addr));
  endtask

  task automatic read_check(input logic [17:0] addr, input logic [31:0] want, input string what);
    logic [31:0] rdata;
    logic error;
    int latency;
    apb(1'b0, addr, 32'h0, rdata, error, latency);
    check(!error && rdata == want, $sformatf(
          "%s: read of %05h gave %08h (error %0b), expected %08h", what, addr, rdata, error, want));
  endtask

  // event of one track, raised for one cycle from the next negative edge
  task automatic raise(input int track, input int code);
    @(negedge clk);
    fe_event = 16'(1 << code);
    fe_event_track = 2'(track);
    @(negedge clk);
    fe_event = 16'h0;
  endtask

  // A write whose setup phase is cycle S, with the event raised in cycle
  // S + offset, the cycle in which the lane or the global block applies the
  // write when the offset is 1.
  task automatic write_with_event(input logic [17:0] addr, input logic [31:0] data, input int track,
                                  input int code, input int offset);
    fork
      write(addr, data);
      begin
        repeat (offset) @(negedge clk);
        raise(track, code);
      end
    join
  endtask

  task automatic write_with_discard(input logic [17:0] addr, input logic [31:0] data);
    fork
      write(addr, data);
      begin
        repeat (2) @(negedge clk);
        out_overflow = 1'b1;
        @(negedge clk);
        out_overflow = 1'b0;
      end
    join
  endtask

  // irq must stay high in every cycle of a window
  bit irq_watch;
  int irq_drops;

  always @(posedge clk) if (irq_watch && !irq) irq_drops++;

  // no lane request may follow a refused block
  bit lane_watch;
  int lane_requests;

  always @(posedge clk) if (lane_watch && lreg_req) lane_requests++;

  task automatic test_refused_blocks();
    logic [31:0] rdata;
    logic error;
    int latency;
    write(track_addr(0, R_TRK_IRQ_ENABLE), 32'hFFFF_FFFF);
    lane_watch = 1'b1;
    for (int block = 1; block < 16; block++) begin
      if (block == BLOCK_GLOBAL || block == BLOCK_SERVO) continue;
      apb(1'b0, {4'(block), 2'd0, R_TRK_IRQ_ENABLE}, 32'h0, rdata, error, latency);
      check(
          error && rdata == 32'h0 && latency == 2, $sformatf(
          "read of block %0d: error %0b, data %08h, pready in S + %0d", block, error, rdata, latency
          ));
      apb(1'b1, {4'(block), 2'd0, R_TRK_IRQ_ENABLE}, 32'h0, rdata, error, latency);
      check(error && latency == 2, $sformatf(
            "write to block %0d: error %0b, pready in S + %0d", block, error, latency));
    end
    if (TPL < 4) begin
      apb(1'b0, track_addr(TPL, R_TRK_IRQ_ENABLE), 32'h0, rdata, error, latency);
      check(error && rdata == 32'h0 && latency == 2, $sformatf(
            "read of track %0d: error %0b, data %08h, pready in S + %0d", TPL, error, rdata, latency
            ));
    end
    // the servo block answers on its own bus, one cycle later than a refusal
    apb(1'b0, {4'(BLOCK_SERVO), 2'd0, R_TRK_IRQ_ENABLE}, 32'h0, rdata, error, latency);
    check(error && rdata == 32'h0 && latency == 3, $sformatf(
          "read of the servo block: error %0b, data %08h, pready in S + %0d", error, rdata, latency
          ));
    lane_watch = 1'b0;
    check(lane_requests == 0, $sformatf("%0d lane requests for refused blocks", lane_requests));
    read_check(track_addr(0, R_TRK_IRQ_ENABLE), 32'h0000_FFFF, "enable after refused writes");
    write(track_addr(0, R_TRK_IRQ_ENABLE), 32'h0);
  endtask

  // A W1C write that meets its event leaves the bit set and irq high.
  task automatic test_status_clear(input int track, input int code);
    write(track_addr(track, R_TRK_IRQ_ENABLE), 1 << code);
    raise(track, code);
    repeat (4) @(negedge clk);
    check(irq, $sformatf("irq low after event %0d of track %0d", code, track));
    irq_watch = 1'b1;
    irq_drops = 0;
    write_with_event(track_addr(track, R_TRK_IRQ_STATUS), 1 << code, track, code, 1);
    repeat (4) @(negedge clk);
    irq_watch = 1'b0;
    check(irq_drops == 0, $sformatf(
          "irq fell %0d times at a clear that met event %0d of track %0d", irq_drops, code, track));
    read_check(track_addr(track, R_TRK_IRQ_STATUS), 1 << code, "status after a met clear");

    // a clear alone ends the interrupt
    write(track_addr(track, R_TRK_IRQ_STATUS), 1 << code);
    read_check(track_addr(track, R_TRK_IRQ_STATUS), 32'h0, "status after a clear");
    repeat (4) @(negedge clk);
    check(!irq, $sformatf("irq high after clear of event %0d of track %0d", code, track));
    write(track_addr(track, R_TRK_IRQ_ENABLE), 32'h0);
  endtask

  // A COUNT write counts the events raised from the cycle in which the lane
  // applies it, so an event there reads 1 whichever turn the track has. The
  // setup phase lands in a cycle of the given phase modulo 4.
  task automatic test_count_clear(input int track, input int code, input int offset,
                                  input int phase, input bit saturate);
    logic [17:0] count_addr = track_addr(track, R_COUNT_BASE + 12'(4 * code));
    int events = saturate ? SATURATE_EVENTS : 3;
    write(count_addr, 32'h0);
    for (int i = 0; i < events; i++) begin
      raise(track, code);
      repeat (3) @(negedge clk);
    end
    read_check(count_addr, (events > 255) ? 255 : events, "count before the clear");
    while ((cycle + 1) % 4 != phase) @(negedge clk);
    write_with_event(count_addr, 32'h0, track, code, offset);
    repeat (8) @(negedge clk);
    read_check(count_addr, 32'h1, $sformatf(
               "count after a clear that met an event in S + %0d", offset));
    write(count_addr, 32'h0);
    read_check(count_addr, 32'h0, "count after a clear");
  endtask

  // ENABLE cleared and set again by back-to-back writes stays low as applied
  // for exactly ENABLE_LOW_MIN cycles and reads back as written, and a low
  // phase longer than that is applied as written.
  task automatic test_enable_low(input int track);
    write(track_addr(track, R_TRK_CTRL), 32'h1);
    repeat (ENABLE_LOW_MIN + 8) @(negedge clk);
    write(track_addr(track, R_TRK_CTRL), 32'h0);
    write(track_addr(track, R_TRK_CTRL), 32'h1);
    check(!trk_ctrl_applied[track*32+F_CTRL_ENABLE], $sformatf(
          "track %0d: ENABLE applied two transfers after it was cleared", track));
    read_check(track_addr(track, R_TRK_CTRL), 32'h1, "TRK_CTRL during the low phase");
    repeat (ENABLE_LOW_MIN + 8) @(negedge clk);
    check(low_last[track] == ENABLE_LOW_MIN, $sformatf(
          "track %0d: a short clear of ENABLE applied for %0d cycles, expected %0d",
          track,
          low_last[track],
          ENABLE_LOW_MIN
          ));
    write(track_addr(track, R_TRK_CTRL), 32'h0);
    repeat (LONG_LOW) @(negedge clk);
    write(track_addr(track, R_TRK_CTRL), 32'h1);
    check(trk_ctrl_applied[track*32+F_CTRL_ENABLE], $sformatf(
          "track %0d: ENABLE not applied with pready after a long low phase", track));
    write(track_addr(track, R_TRK_CTRL), 32'h0);
  endtask

  task automatic test_global_clear(input bit saturate);
    int discards = saturate ? GLOBAL_COUNT_MAX + 3 : 2;
    write(global_addr(R_GLB_IRQ_ENABLE), 32'h1);
    for (int i = 0; i < discards; i++) begin
      @(negedge clk);
      out_overflow = 1'b1;
    end
    @(negedge clk);
    out_overflow = 1'b0;
    read_check(global_addr(R_GLB_OVERFLOW_COUNT),
               (discards > GLOBAL_COUNT_MAX) ? GLOBAL_COUNT_MAX : discards,
               "overflow count before the clear");
    repeat (2) @(negedge clk);
    check(irq, "irq low after a row discard");
    irq_watch = 1'b1;
    irq_drops = 0;
    write_with_discard(global_addr(R_GLB_IRQ_STATUS), 32'h1);
    repeat (4) @(negedge clk);
    irq_watch = 1'b0;
    check(irq_drops == 0, $sformatf(
          "irq fell %0d times at a global clear that met a discard", irq_drops));
    read_check(global_addr(R_GLB_IRQ_STATUS), 32'h1, "global status after a met clear");
    write_with_discard(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
    read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h1, "overflow count after a met clear");
    write(global_addr(R_GLB_IRQ_STATUS), 32'h1);
    write(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0);
    read_check(global_addr(R_GLB_IRQ_STATUS), 32'h0, "global status after a clear");
    read_check(global_addr(R_GLB_OVERFLOW_COUNT), 32'h0, "overflow count after a clear");
    write(global_addr(R_GLB_IRQ_ENABLE), 32'h0);
  endtask

  initial begin
    rst_n = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    out_overflow = 1'b0;
    fe_event = '0;
    fe_event_track = '0;
    errors = 0;
    checks = 0;
    irq_watch = 1'b0;
    lane_watch = 1'b0;
    lane_requests = 0;
    repeat (3) @(posedge clk);
    #(0.1);
    rst_n = 1'b1;

    test_refused_blocks();
    for (int track = 0; track < TPL; track++) begin
      test_status_clear(track, (5 * track + 3) % 16);

      // the setup phase lands on every phase of the counter ring
      for (int phase = 0; phase < 4; phase++) begin
        for (int offset = 1; offset <= 4; offset++)
        test_count_clear(track, phase * 4 + offset - 1, offset, phase, 1'b0);
      end
      for (int phase = 0; phase < 4; phase++) test_count_clear(track, 15 - phase, 1, phase, 1'b1);
    end
    test_global_clear(1'b0);
    test_global_clear(1'b1);
    for (int track = 0; track < TPL; track++) test_enable_low(track);

    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
