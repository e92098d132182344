// Top-level testbench of the read channel
`timescale 1ns / 1ps

module rft_tb_top #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
);
  import rft_tb_pkg::*;

  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  `include "rft_servo.vh"

  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam real ClockPeriod = 3.0;
  localparam integer BM_W = 12;

  // DUT ports
  logic                   clk;
  logic                   rst_n;
  logic [NUM_LANES*8-1:0] adc_sample;
  logic [  NUM_LANES-1:0] adc_frame;
  logic [  NUM_LANES-1:0] afe_valid;
  logic [NUM_LANES*2-1:0] afe_track;
  logic [NUM_LANES*8-1:0] afe_vga;
  logic [NUM_LANES*8-1:0] afe_offset;
  logic [       NT*8-1:0] wr_tdata;
  logic [         NT-1:0] wr_tvalid;
  logic [         NT-1:0] wr_tready;
  logic [         NT-1:0] wr_tlast;
  logic [  NUM_LANES-1:0] wb_strobe;
  logic [NUM_LANES*2-1:0] wb_track;
  logic [  NUM_LANES-1:0] wb_nrz;
  logic [NUM_LANES*3-1:0] wb_precomp;
  logic [         NT-1:0] wb_gate;
  logic [           17:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           31:0] pwdata;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic [           63:0] m_axis_tdata;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic                   m_axis_tlast;
  logic [           31:0] m_axis_tuser;
  logic                   irq;
  logic [  SRV_ADC_W-1:0] servo_sample;
  logic                   servo_frame;
  logic [  SRV_REC_W-1:0] m_servo_tdata;
  logic                   m_servo_tvalid;
  logic                   m_servo_tready;
  logic                   m_servo_tlast;

  rft_rdc #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .FIR_TAPS(FIR_TAPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_frame(adc_frame),
      .afe_valid(afe_valid),
      .afe_track(afe_track),
      .afe_vga(afe_vga),
      .afe_offset(afe_offset),
      .wr_tdata(wr_tdata),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tlast(wr_tlast),
      .wb_strobe(wb_strobe),
      .wb_track(wb_track),
      .wb_nrz(wb_nrz),
      .wb_precomp(wb_precomp),
      .wb_gate(wb_gate),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq),
      .servo_sample(servo_sample),
      .servo_frame(servo_frame),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tlast(m_servo_tlast)
  );

  // cover points of the test plan
  rft_tb_cov #(
      .NUM_LANES(NUM_LANES),
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_cov (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq)
  );

  rft_tb_servo_cov u_servo_cov (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready)
  );

  // run settings
  string            test_name;
  string            case_dir;
  int unsigned      seed;
  bit               dump_on;
  longint           max_cycles;

  // test state
  rft_tb_track      chan               [       NT];
  rft_tb_scoreboard sb;
  rft_tb_apb        apb;
  rft_tb_rng        ready_rng;
  longint           edges;
  longint           origin;
  longint           cycle;
  longint           checks;
  int               errors;
  bit               in_reset;
  int               reset_edges;
  int               ready_mode;
  int               ready_low_permille;
  int               ready_period;
  int               ready_low_cycles;
  int               fd_regs;
  int               fd_out;
  int               fd_resets;
  int               fd_adc             [NUM_LANES];
  int               last_adc_code      [NUM_LANES];
  longint           reset_asserted;
  longint           reset_release;
  longint           shift_from;
  int               shift_cycles;
  int               afe_updates        [       NT];
  int               afe_last_vga       [       NT];
  int               afe_last_ofs       [       NT];
  int               out_beats;

  // servo readers and the servo stream sink
  localparam int SrvIdle = 0;
  localparam int SrvNoise = 1;
  localparam int SrvPattern = 2;

  rft_tb_servo                 srv                    [SRV_HEADS];
  int                          srv_kind               [SRV_HEADS];
  longint                      srv_phase;
  bit                          srv_dump;
  int                          fd_srv_in;
  int                          fd_srv_out;
  int                          fd_srv_ready;
  int                          srv_in_count;
  rft_tb_rng                   srv_ready_rng;
  int                          srv_ready_low_permille;
  longint                      srv_stall_from         [        $];
  longint                      srv_stall_to           [        $];
  bit                          srv_ready_now;
  bit                          srv_held;
  logic        [SRV_REC_W-1:0] srv_held_data;
  logic        [SRV_REC_W-1:0] srv_rec_data           [        $];
  longint                      srv_rec_cycle          [        $];
  logic        [SRV_REC_W-1:0] srv_head_data          [SRV_HEADS] [$];
  longint                      srv_head_cycle         [SRV_HEADS] [$];

  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;
  localparam int ReadyPeriodic = 2;

  // register port requester
  rft_tb_apb_if apb_bus (.clk(clk));

  assign psel = apb_bus.psel;
  assign penable = apb_bus.penable;
  assign pwrite = apb_bus.pwrite;
  assign paddr = apb_bus.paddr;
  assign pwdata = apb_bus.pwdata;
  assign apb_bus.prdata = prdata;
  assign apb_bus.pready = pready;
  assign apb_bus.pslverr = pslverr;
  assign apb_bus.cycle = cycle;

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  // errors outside the scoreboard
  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $error("%s", text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  always @(posedge clk) edges <= edges + 1;
  assign cycle = edges - origin;

  // ADC drive and dump. The values driven after edge c are sampled at edge
  // c + 1, which is the cycle number they are dumped with. From cycle
  // shift_from on the AFE delivers its stream shift_cycles later, and the
  // cycles in between repeat the last code without a frame marker.
  always @(posedge clk) begin
    longint next_cycle;
    longint stream;
    bit     repeated;
    int     position;
    int     frame;
    next_cycle = cycle + 1;
    stream     = stream_cycle(next_cycle);
    repeated   = next_cycle >= shift_from && next_cycle < shift_from + shift_cycles;
    position   = position_of(stream);
    frame      = frame_of(stream);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int code;
      if (repeated) code = last_adc_code[lane];
      else if (position < TRACKS_PER_LANE) code = chan[lane*TRACKS_PER_LANE+position].adc(frame);
      else code = int'(ready_rng.below(256)) - 128;
      last_adc_code[lane] = code;
      adc_sample[lane*8+:8] <= code[7:0];
      adc_frame[lane] <= (position == 0) && !repeated;
      if (dump_on && next_cycle >= 0 && fd_adc[lane] != 0)
        $fdisplay(fd_adc[lane], "%0d %0d %0d", next_cycle, code, (position == 0) && !repeated);
    end
  end

  // AFE control bus into the AFE models
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (afe_valid[lane]) begin
          automatic int slot = int'(afe_track[lane*2+:2]);
          automatic int g = lane * TRACKS_PER_LANE + slot;
          automatic int frame = frame_of(cycle);
          check(slot < TRACKS_PER_LANE, $sformatf("AFE update for slot %0d of lane %0d", slot, lane
                ));
          if (slot < TRACKS_PER_LANE) begin
            chan[g].afe_update(frame, int'(afe_vga[lane*8+:8]), int'($signed(afe_offset[lane*8+:8]
                               )));
            afe_updates[g]++;
            afe_last_vga[g] = int'(afe_vga[lane*8+:8]);
            afe_last_ofs[g] = int'($signed(afe_offset[lane*8+:8]));
          end
        end
      end
    end
  end

  // output sink
  always @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready && in_reset) begin
      check(reset_edges < 2, "stream transfer while the block is in reset");
    end else if (m_axis_tvalid && m_axis_tready) begin
      sb.beat(m_axis_tdata, m_axis_tuser, m_axis_tlast);
      out_beats++;
      if (dump_on && fd_out != 0)
        $fdisplay(fd_out, "%0d %016h %08h %0d", cycle, m_axis_tdata, m_axis_tuser, m_axis_tlast);
    end
    case (ready_mode)
      ReadyRandom: m_axis_tready <= ready_rng.below(1000) >= ready_low_permille;
      ReadyPeriodic: m_axis_tready <= (cycle % ready_period) >= ready_low_cycles;
      default: m_axis_tready <= 1'b1;
    endcase
  end

  // Servo port: the four readers in turn, servo_frame high with head 0. As
  // on the ADC port, the value driven after edge c is sampled at edge c + 1
  // and dumped with that cycle.
  always @(posedge clk) begin
    longint next_cycle;
    int     head;
    int     code;
    next_cycle = cycle + 1;
    head = int'((next_cycle - srv_phase) % SRV_HEADS);
    if (head < 0) head += SRV_HEADS;
    code = 0;
    if (next_cycle >= 0 && srv_kind[head] == SrvPattern) code = srv[head].sample(next_cycle);
    else if (next_cycle >= 0 && srv_kind[head] == SrvNoise) code = srv[head].noise_sample();
    servo_sample <= code[SRV_ADC_W-1:0];
    servo_frame  <= (head == 0);
    if (srv_dump && next_cycle >= 0 && fd_srv_in != 0) begin
      if (srv_in_count > 0 && srv_in_count % 64 == 0) $fwrite(fd_srv_in, "\n");
      if (srv_in_count % 64 == 0) $fwrite(fd_srv_in, "%0d", next_cycle);
      if (head == 0) $fwrite(fd_srv_in, " %02h*", code[7:0]);
      else $fwrite(fd_srv_in, " %02h", code[7:0]);
      srv_in_count++;
    end
  end

  // Servo stream sink: every record is checked against the stream rules and
  // kept with its cycle. TREADY is low in the stall windows and, outside
  // them, low for a random share of the cycles.
  always @(posedge clk) begin
    bit ready;
    if (m_servo_tvalid && m_servo_tready && in_reset) begin
      check(reset_edges < 2, "servo stream transfer while the block is in reset");
    end else if (!in_reset) begin
      if (srv_held)
        check(m_servo_tvalid && m_servo_tdata == srv_held_data, $sformatf(
              "servo record %016h withdrawn or changed before it was taken", srv_held_data));
      if (m_servo_tvalid) check(m_servo_tlast, "servo record without TLAST");
      if (m_servo_tvalid && m_servo_tready) begin
        automatic int head = int'(m_servo_tdata[SRV_REC_HEAD_LSB+:SRV_HEAD_W]);
        srv_rec_data.push_back(m_servo_tdata);
        srv_rec_cycle.push_back(cycle);
        srv_head_data[head].push_back(m_servo_tdata);
        srv_head_cycle[head].push_back(cycle);
        if (srv_dump && fd_srv_out != 0)
          $fdisplay(fd_srv_out, "%0d %016h %0d", cycle, m_servo_tdata, m_servo_tlast);
      end
    end
    srv_held = !in_reset && m_servo_tvalid && !m_servo_tready;
    srv_held_data = m_servo_tdata;
    ready = 1'b1;
    foreach (srv_stall_from[i]) begin
      if (cycle + 1 >= srv_stall_from[i] && cycle + 1 < srv_stall_to[i]) ready = 1'b0;
    end
    if (ready && srv_ready_low_permille > 0)
      ready = srv_ready_rng.below(1000) >= srv_ready_low_permille;
    if (srv_dump && fd_srv_ready != 0 && cycle + 1 >= 0 && ready != srv_ready_now)
      $fdisplay(fd_srv_ready, "%0d %0d", cycle + 1, ready);
    srv_ready_now = ready;
    m_servo_tready <= ready;
  end

  // Outputs held quiet in reset. A flop that
  // starts from a random state takes the asynchronous reset at its first
  // clock edge, so the checks start two edges into the reset.
  always @(posedge clk) begin
    reset_edges <= in_reset ? reset_edges + 1 : 0;
    if (in_reset && reset_edges >= 2) begin
      check(!pready && !pslverr, "APB response while the block is in reset");
      check(!m_axis_tvalid, "TVALID while the block is in reset");
      check(!m_servo_tvalid, "servo TVALID while the block is in reset");
      check(afe_valid == '0, "AFE update while the block is in reset");
      check(!irq, "irq while the block is in reset");
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $error("watchdog: test %s still running after %0d cycles", test_name, cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  `include "rft_tb_harness.svh"
  `include "rft_tb_tests.svh"
  `include "rft_tb_tests_loops.svh"
  `include "rft_tb_write.svh"
  `include "rft_tb_tests_data.svh"
  `include "rft_tb_tests_stat.svh"
  `include "rft_tb_tests_random.svh"
  `include "rft_tb_tests_acq.svh"
  `include "rft_tb_tests_review.svh"
  `include "rft_tb_tests_saturate.svh"
  `include "rft_tb_tests_servo.svh"
  `include "rft_tb_tests_corner.svh"

  // The gate-level run sees the ports alone, so the probes of internal
  // streams are left out there.
`ifndef RFT_TB_PORTS_ONLY
  // The first valid front-end word of a started track must be the sample
  // that the specification makes sample 0 of its run, in the cycle it gives
  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_run
      always @(posedge clk) begin
        if (rst_n && u_dut.g_lane[lane].u_lane.u_fe.fe_valid) begin
          automatic int slot = int'(u_dut.g_lane[lane].u_lane.u_fe.fe_track);
          automatic int g = lane * TRACKS_PER_LANE + slot;
          if (slot < TRACKS_PER_LANE && run_watch[g] && !run_seen[g]) begin
            check(cycle == run_fe_cycle[g], $sformatf(
                  "track %0d: first front-end word of the run in cycle %0d, expected %0d",
                  g,
                  cycle,
                  run_fe_cycle[g]
                  ));
            run_seen[g] = 1'b1;
          end
        end
      end
    end
  endgenerate

  // stream monitors of every lane
  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_mon
      rft_tb_word_mon #(
          .NAME ("fe"),
          .LANE (lane),
          .WIDTH(X_W)
      ) u_fe_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .valid(u_dut.g_lane[lane].u_lane.u_fe.fe_valid),
          .track(u_dut.g_lane[lane].u_lane.u_fe.fe_track),
          .value(u_dut.g_lane[lane].u_lane.u_fe.fe_sample),
          .flags(u_dut.g_lane[lane].u_lane.u_fe.fe_flags)
      );

      rft_tb_word_mon #(
          .NAME ("itr"),
          .LANE (lane),
          .WIDTH(X_W)
      ) u_itr_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .valid(u_dut.g_lane[lane].u_lane.u_itr.itr_valid),
          .track(u_dut.g_lane[lane].u_lane.u_itr.itr_track),
          .value(u_dut.g_lane[lane].u_lane.u_itr.itr_sample),
          .flags(u_dut.g_lane[lane].u_lane.u_itr.itr_flags)
      );

      rft_tb_word_mon #(
          .NAME ("eq"),
          .LANE (lane),
          .WIDTH(Y_W)
      ) u_eq_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .valid(u_dut.g_lane[lane].u_lane.u_eq.eq_valid),
          .track(u_dut.g_lane[lane].u_lane.u_eq.eq_track),
          .value(u_dut.g_lane[lane].u_lane.u_eq.eq_y),
          .flags(u_dut.g_lane[lane].u_lane.u_eq.eq_flags)
      );

      rft_tb_tdet_mon #(
          .LANE(lane)
      ) u_tdet_mon (
          .clk     (clk),
          .rst_n   (rst_n),
          .cycle   (cycle),
          .valid   (u_dut.g_lane[lane].u_lane.tdet_valid),
          .track   (u_dut.g_lane[lane].u_lane.tdet_track),
          .decision(u_dut.g_lane[lane].u_lane.tdet_bit),
          .y       (u_dut.g_lane[lane].u_lane.tdet_y),
          .s       (u_dut.g_lane[lane].u_lane.tdet_s),
          .flags   (u_dut.g_lane[lane].u_lane.tdet_flags)
      );

      rft_tb_state_mon #(
          .NAME ("freq"),
          .LANE (lane),
          .TPL  (TRACKS_PER_LANE),
          .WIDTH(PERIOD_W)
      ) u_freq_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .state(u_dut.g_lane[lane].u_lane.itr_freq_state)
      );

      rft_tb_state_mon #(
          .NAME ("gain"),
          .LANE (lane),
          .TPL  (TRACKS_PER_LANE),
          .WIDTH(32)
      ) u_gain_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .state(u_dut.g_lane[lane].u_lane.agc_gain_state)
      );

      rft_tb_bmu_mon #(
          .LANE(lane),
          .BM_W(BM_W)
      ) u_bmu_mon (
          .clk   (clk),
          .rst_n (rst_n),
          .cycle (cycle),
          .valid (u_dut.g_lane[lane].u_lane.u_sova.u_bmu.bmu_valid),
          .track (u_dut.g_lane[lane].u_lane.u_sova.u_bmu.bmu_track),
          .metric(u_dut.g_lane[lane].u_lane.u_sova.u_bmu.bmu_metric)
      );

      rft_tb_event_mon #(
          .LANE(lane)
      ) u_event_mon (
          .clk      (clk),
          .rst_n    (rst_n),
          .cycle    (cycle),
          .fe_event (u_dut.g_lane[lane].u_lane.u_fe.fe_event),
          .fe_track (u_dut.g_lane[lane].u_lane.u_fe.fe_event_track),
          .itr_event(u_dut.g_lane[lane].u_lane.u_itr.itr_event),
          .itr_track(u_dut.g_lane[lane].u_lane.u_itr.itr_event_track),
          .frm_event(u_dut.g_lane[lane].u_lane.u_frm.frm_event),
          .frm_track(u_dut.g_lane[lane].u_lane.u_frm.frm_event_track)
      );

      rft_tb_dec_mon #(
          .LANE(lane),
          .TRACKS_PER_LANE(TRACKS_PER_LANE)
      ) u_dec_mon (
          .clk  (clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .valid(u_dut.g_lane[lane].u_lane.u_sova.sova_valid),
          .track(u_dut.g_lane[lane].u_lane.u_sova.sova_track),
          .hard (u_dut.g_lane[lane].u_lane.u_sova.sova_bit),
          .rel  (u_dut.g_lane[lane].u_lane.u_sova.sova_rel),
          .y    (u_dut.g_lane[lane].u_lane.u_sova.sova_y),
          .flags(u_dut.g_lane[lane].u_lane.u_sova.sova_flags)
      );
    end
  endgenerate

  // post-processor words and events of every lane
  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ppp_mon
      rft_tb_ppp_mon #(
          .LANE(lane)
      ) u_ppp_mon (
          .clk        (clk),
          .rst_n      (rst_n),
          .cycle      (cycle),
          .valid      (u_dut.g_lane[lane].u_lane.ppp_valid),
          .track      (u_dut.g_lane[lane].u_lane.ppp_track),
          .hard       (u_dut.g_lane[lane].u_lane.ppp_bit),
          .rel        (u_dut.g_lane[lane].u_lane.ppp_rel),
          .flags      (u_dut.g_lane[lane].u_lane.ppp_flags),
          .bitpos     (u_dut.g_lane[lane].u_lane.ppp_bitpos),
          .row        (u_dut.g_lane[lane].u_lane.ppp_row),
          .seg_flags  (u_dut.g_lane[lane].u_lane.ppp_seg_flags),
          .parity     (u_dut.g_lane[lane].u_lane.ppp_parity),
          .event_bits (u_dut.g_lane[lane].u_lane.ppp_event),
          .event_track(u_dut.g_lane[lane].u_lane.ppp_event_track)
      );
    end
  endgenerate
`else
  // Without the probes, a started track's run counts as begun in the cycle
  // that the specification gives for its first front-end word.
  always @(posedge clk) begin
    for (int g = 0; g < NT; g++) begin
      if (run_watch[g] && !run_seen[g] && cycle >= run_fe_cycle[g]) run_seen[g] = 1'b1;
    end
  end
`endif

  initial begin
    string dump_text;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    dump_on = 1;
    if ($value$plusargs("dump=%s", dump_text)) dump_on = (dump_text != "0");
    run_test();
  end
endmodule
