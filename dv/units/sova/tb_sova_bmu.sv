// Unit testbench of the detector front half: branch metrics, store and ACS ring
module tb_sova_bmu;

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam int TPL = 4;
  localparam int BM_W = 12;
  localparam int REG_W = 32;
  localparam int RESET_CYCLES = 8;
  // The detector input is 13 cycles behind the front end, so it carries
  // slot 3 in the first cycle after reset. Reset is released in cycle -9.
  localparam int IN_STAGE = 13;
  localparam int BMU_LATENCY = 5;
  localparam int RELEASE_CYCLE = -9;
  localparam int DRAIN_CYCLES = 24;
  localparam int ACK_LIMIT = 5;
  localparam int WATCHDOG_MARGIN = 2000;
  localparam int MAX_REPORTS = 20;
  localparam longint EXPECT_ACK = -1;
  localparam longint EXPECT_NONE = -2;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // detector input and register images
  logic                                  eq_valid;
  logic [                    SLOT_W-1:0] eq_track;
  logic [                       Y_W-1:0] eq_y;
  logic [                    FLAG_W-1:0] eq_flags;
  logic [                 TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [                 TPL*REG_W-1:0] lregs_det_cfg;
  logic [                 TPL*REG_W-1:0] lregs_det_target;
  logic [                       TPL-1:0] lregs_ctx_reset;

  // unit register bus
  logic                                  lregs_ureg_req;
  logic                                  lregs_ureg_write;
  logic [                    SLOT_W-1:0] lregs_ureg_track;
  logic [                          11:0] lregs_ureg_addr;
  logic [                          31:0] lregs_ureg_wdata;
  logic                                  sova_reg_ack;
  logic [                          31:0] sova_reg_rdata;

  // internal words
  logic [          NUM_CTX*2*PRED_W-1:0] pstore_pred_s0;
  logic [           NUM_BRANCH*TB_W-1:0] pstore_tb_s1;
  logic [NUM_CTX*(WMANT_W+WSHIFT_W)-1:0] pstore_weight_s2;
  logic [             NUM_CTX*ADD_W-1:0] pstore_add_s3;
  logic                                  bmu_valid;
  logic [                    SLOT_W-1:0] bmu_track;
  logic [           NUM_BRANCH*BM_W-1:0] bmu_metric;
  logic [                       Y_W-1:0] bmu_y;
  logic [                    FLAG_W-1:0] bmu_flags;
  logic                                  bmu_restart;
  logic [                           3:0] bmu_delta_shift;
  logic                                  acs_valid;
  logic [                    SLOT_W-1:0] acs_track;
  logic [                   NUM_CTX-1:0] acs_dec;
  logic [             NUM_CTX*REL_W-1:0] acs_delta;
  logic [                       Y_W-1:0] acs_y;
  logic [                    FLAG_W-1:0] acs_flags;
  logic [                           3:0] acs_best;
  logic                                  acs_restart;

  rft_sova_bmu #(
      .TRACKS_PER_LANE(TPL),
      .IN_STAGE(IN_STAGE)
  ) u_bmu (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(lregs_det_target),
      .pstore_pred_s0(pstore_pred_s0),
      .pstore_tb_s1(pstore_tb_s1),
      .pstore_weight_s2(pstore_weight_s2),
      .pstore_add_s3(pstore_add_s3),
      .bmu_valid(bmu_valid),
      .bmu_track(bmu_track),
      .bmu_metric(bmu_metric),
      .bmu_y(bmu_y),
      .bmu_flags(bmu_flags),
      .bmu_restart(bmu_restart),
      .bmu_delta_shift(bmu_delta_shift)
  );

  rft_sova_pstore #(
      .TRACKS_PER_LANE(TPL)
  ) u_pstore (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(lregs_det_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .pstore_reg_ack(sova_reg_ack),
      .pstore_reg_rdata(sova_reg_rdata),
      .upd_valid(1'b0),
      .upd_track(2'd0),
      .upd_ctx(4'd0),
      .upd_p1(8'd0),
      .upd_p2(8'd0),
      .upd_add(8'd0),
      .upd_weight(8'd0),
      .upd_tb0(10'd0),
      .upd_tb1(10'd0),
      .stat_rd_ctx(4'd0),
      .pstore_stat_p1(),
      .pstore_stat_p2(),
      .pstore_stat_add(),
      .pstore_stat_weight(),
      .pstore_stat_tb0(),
      .pstore_stat_tb1(),
      .pstore_pred_s0(pstore_pred_s0),
      .pstore_tb_s1(pstore_tb_s1),
      .pstore_weight_s2(pstore_weight_s2),
      .pstore_add_s3(pstore_add_s3)
  );

  rft_sova_acs #(
      .IN_STAGE(IN_STAGE + BMU_LATENCY)
  ) u_acs (
      .clk(clk),
      .rst_n(rst_n),
      .bmu_valid(bmu_valid),
      .bmu_track(bmu_track),
      .bmu_metric(bmu_metric),
      .bmu_y(bmu_y),
      .bmu_flags(bmu_flags),
      .bmu_restart(bmu_restart),
      .bmu_delta_shift(bmu_delta_shift),
      .acs_valid(acs_valid),
      .acs_track(acs_track),
      .acs_dec(acs_dec),
      .acs_delta(acs_delta),
      .acs_y(acs_y),
      .acs_flags(acs_flags),
      .acs_best(acs_best),
      .acs_restart(acs_restart)
  );

  // scenario files
  string                        casedir;
  string                        scenario;
  int                           num_cycles;
  logic                         stim_valid    [];
  logic   [         SLOT_W-1:0] stim_track    [];
  logic   [            Y_W-1:0] stim_y        [];
  logic   [         FLAG_W-1:0] stim_flags    [];
  int                           image_cycle   [$ ];
  int                           image_slot    [$ ];
  logic   [               11:0] image_offset  [$ ];
  logic   [               31:0] image_value   [$ ];
  int                           bus_cycle     [$ ];
  logic                         bus_write     [$ ];
  logic   [         SLOT_W-1:0] bus_slot      [$ ];
  logic   [               11:0] bus_addr      [$ ];
  logic   [               31:0] bus_wdata     [$ ];
  longint                       bus_expect    [$ ];
  int                           bmu_cycle_q   [$ ];
  int                           bmu_track_q   [$ ];
  logic   [NUM_BRANCH*BM_W-1:0] bmu_metric_q  [$ ];
  int                           acs_cycle_q   [$ ];
  int                           acs_track_q   [$ ];
  logic   [        NUM_CTX-1:0] acs_dec_q     [$ ];
  logic   [  NUM_CTX*REL_W-1:0] acs_delta_q   [$ ];
  logic   [            Y_W-1:0] acs_y_q       [$ ];
  logic   [         FLAG_W-1:0] acs_flags_q   [$ ];
  logic   [                3:0] acs_best_q    [$ ];
  logic                         acs_restart_q [$ ];

  // results
  int                           checks = 0;
  int                           errors = 0;
  int                           bmu_words = 0;
  int                           acs_words = 0;
  int                           bus_acks = 0;
  int                           dump_bmu;
  int                           dump_acs;
  bit                           loaded = 1'b0;

  function automatic int open_case(string name);
    int fd;
    fd = $fopen($sformatf("%s/%s/%s", casedir, scenario, name), "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s/%s/%s", casedir, scenario, name);
      $display("TEST FAILED");
      $finish;
    end
    return fd;
  endfunction

  function automatic int read_count(int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("ERROR: unreadable count in scenario %s", scenario);
      $display("TEST FAILED");
      $finish;
    end
    return value;
  endfunction

  task automatic load_case();
    int fd;
    int count;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int h;
    longint x;
    logic [NUM_BRANCH*BM_W-1:0] metrics;
    logic [63:0] wide;
    logic [15:0] narrow;

    fd = open_case("stim.txt");
    num_cycles = read_count(fd);
    stim_valid = new[num_cycles];
    stim_track = new[num_cycles];
    stim_y = new[num_cycles];
    stim_flags = new[num_cycles];
    for (int cycle = 0; cycle < num_cycles; cycle++) begin
      if ($fscanf(fd, "%d %d %d %d", a, b, c, d) != 4) begin
        $display("ERROR: stim.txt line %0d is unreadable", cycle + 2);
        $display("TEST FAILED");
        $finish;
      end
      stim_valid[cycle] = a[0];
      stim_track[cycle] = b[SLOT_W-1:0];
      stim_y[cycle] = c[Y_W-1:0];
      stim_flags[cycle] = d[FLAG_W-1:0];
    end
    $fclose(fd);

    fd = open_case("image.txt");
    count = read_count(fd);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d %h %h", a, b, c, d) != 4) begin
        $display("ERROR: image.txt entry %0d is unreadable", i);
        $display("TEST FAILED");
        $finish;
      end
      image_cycle.push_back(a);
      image_slot.push_back(b);
      image_offset.push_back(c[11:0]);
      image_value.push_back(d);
    end
    $fclose(fd);

    fd = open_case("bus.txt");
    count = read_count(fd);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d %d %h %h %d", a, b, c, d, e, x) != 6) begin
        $display("ERROR: bus.txt entry %0d is unreadable", i);
        $display("TEST FAILED");
        $finish;
      end
      bus_cycle.push_back(a);
      bus_write.push_back(b[0]);
      bus_slot.push_back(c[SLOT_W-1:0]);
      bus_addr.push_back(d[11:0]);
      bus_wdata.push_back(e);
      bus_expect.push_back(x);
    end
    $fclose(fd);

    fd = open_case("exp_bmu.txt");
    count = read_count(fd);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d", a, b) != 2) begin
        $display("ERROR: exp_bmu.txt entry %0d is unreadable", i);
        $display("TEST FAILED");
        $finish;
      end
      for (int branch = 0; branch < NUM_BRANCH; branch++) begin
        if ($fscanf(fd, "%d", c) != 1) begin
          $display("ERROR: exp_bmu.txt entry %0d has too few metrics", i);
          $display("TEST FAILED");
          $finish;
        end
        metrics[branch*BM_W+:BM_W] = c[BM_W-1:0];
      end
      bmu_cycle_q.push_back(a);
      bmu_track_q.push_back(b);
      bmu_metric_q.push_back(metrics);
    end
    $fclose(fd);

    fd = open_case("exp_acs.txt");
    count = read_count(fd);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d %h %h %d %d %d %d", a, b, narrow, wide, e, f, g, h) != 8) begin
        $display("ERROR: exp_acs.txt entry %0d is unreadable", i);
        $display("TEST FAILED");
        $finish;
      end
      acs_cycle_q.push_back(a);
      acs_track_q.push_back(b);
      acs_dec_q.push_back(narrow);
      acs_delta_q.push_back(wide);
      acs_y_q.push_back(e[Y_W-1:0]);
      acs_flags_q.push_back(f[FLAG_W-1:0]);
      acs_best_q.push_back(g[3:0]);
      acs_restart_q.push_back(h[0]);
    end
    $fclose(fd);

    dump_bmu = $fopen($sformatf("%s/%s/bmu_l0.txt", casedir, scenario), "w");
    dump_acs = $fopen($sformatf("%s/%s/acs_l0.txt", casedir, scenario), "w");
  endtask

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: %s", text);
  endfunction

  // Register images, changed from the cycle the scenario gives. A TRK_CTRL
  // write with CTX_RESET set is a one-cycle pulse, as the lane registers
  // send it, and the bit itself reads as zero.
  task automatic apply_images(int cycle);
    logic [TPL*REG_W-1:0] ctrl;
    logic [TPL*REG_W-1:0] cfg;
    logic [TPL*REG_W-1:0] target;
    logic [TPL-1:0] pulse;
    ctrl = lregs_trk_ctrl;
    cfg = lregs_det_cfg;
    target = lregs_det_target;
    pulse = '0;
    while (image_cycle.size() > 0 && image_cycle[0] <= cycle) begin
      case (image_offset[0])
        R_TRK_CTRL: begin
          pulse[image_slot[0]] = image_value[0][F_CTRL_CTX_RESET];
          ctrl[image_slot[0]*REG_W+:REG_W] = image_value[0] & ~(32'd1 << F_CTRL_CTX_RESET);
        end
        R_DET_CFG: cfg[image_slot[0]*REG_W+:REG_W] = image_value[0];
        R_DET_TARGET: target[image_slot[0]*REG_W+:REG_W] = image_value[0];
        default: report($sformatf("image write to unknown offset %h", image_offset[0]));
      endcase
      void'(image_cycle.pop_front());
      void'(image_slot.pop_front());
      void'(image_offset.pop_front());
      void'(image_value.pop_front());
    end
    lregs_trk_ctrl   <= ctrl;
    lregs_det_cfg    <= cfg;
    lregs_det_target <= target;
    lregs_ctx_reset  <= pulse;
  endtask

  // unit register bus, one request outstanding
  int            pend_cycle = -1;
  longint        pend_expect;
  logic   [11:0] pend_addr;

  task automatic drive_bus(int cycle);
    lregs_ureg_req <= 1'b0;
    if (bus_cycle.size() > 0 && bus_cycle[0] == cycle) begin
      if (pend_cycle >= 0)
        report($sformatf(
               "bus request at cycle %0d while the one of cycle %0d is open", cycle, pend_cycle));
      lregs_ureg_req   <= 1'b1;
      lregs_ureg_write <= bus_write[0];
      lregs_ureg_track <= bus_slot[0];
      lregs_ureg_addr  <= bus_addr[0];
      lregs_ureg_wdata <= bus_wdata[0];
      pend_cycle  = cycle;
      pend_expect = bus_expect[0];
      pend_addr   = bus_addr[0];
      void'(bus_cycle.pop_front());
      void'(bus_write.pop_front());
      void'(bus_slot.pop_front());
      void'(bus_addr.pop_front());
      void'(bus_wdata.pop_front());
      void'(bus_expect.pop_front());
    end
  endtask

  task automatic check_bus(int cycle);
    if (sova_reg_ack) begin
      if (pend_cycle < 0) begin
        report($sformatf("acknowledge without a request at cycle %0d", cycle));
      end else if (pend_expect == EXPECT_NONE) begin
        report($sformatf("request to %h at cycle %0d was acknowledged", pend_addr, pend_cycle));
        pend_cycle = -1;
      end else begin
        checks++;
        bus_acks++;
        if (cycle - pend_cycle > ACK_LIMIT)
          report($sformatf(
                 "request to %h at cycle %0d acknowledged after %0d cycles",
                 pend_addr,
                 pend_cycle,
                 cycle - pend_cycle
                 ));
        if (pend_expect >= 0 && sova_reg_rdata !== pend_expect[31:0])
          report($sformatf(
                 "read of %h at cycle %0d returned %h, expected %h",
                 pend_addr,
                 pend_cycle,
                 sova_reg_rdata,
                 pend_expect[31:0]
                 ));
        pend_cycle = -1;
      end
    end else if (pend_cycle >= 0) begin
      if (pend_expect == EXPECT_NONE && cycle - pend_cycle >= ACK_LIMIT) begin
        checks++;
        pend_cycle = -1;
      end else if (pend_expect != EXPECT_NONE && cycle - pend_cycle > ACK_LIMIT) begin
        report($sformatf("request to %h at cycle %0d not acknowledged", pend_addr, pend_cycle));
        pend_cycle = -1;
      end
    end
  endtask

  task automatic check_bmu(int cycle);
    if (bmu_valid) begin
      $fwrite(dump_bmu, "%0d %0d", cycle, bmu_track);
      for (int branch = 0; branch < NUM_BRANCH; branch++) begin
        $fwrite(dump_bmu, " %0d", bmu_metric[branch*BM_W+:BM_W]);
      end
      $fwrite(dump_bmu, "\n");
      bmu_words++;
      if (bmu_cycle_q.size() == 0 || bmu_cycle_q[0] != cycle) begin
        report($sformatf(
               "branch metrics of track %0d at cycle %0d are not expected", bmu_track, cycle));
        return;
      end
      checks++;
      if (bmu_track !== bmu_track_q[0][SLOT_W-1:0])
        report($sformatf(
               "bmu track %0d at cycle %0d, expected %0d", bmu_track, cycle, bmu_track_q[0]));
      for (int branch = 0; branch < NUM_BRANCH; branch++) begin
        if (bmu_metric[branch*BM_W+:BM_W] !== bmu_metric_q[0][branch*BM_W+:BM_W])
          report($sformatf(
                 "BM_%0d of track %0d at cycle %0d is %0d, expected %0d",
                 branch,
                 bmu_track,
                 cycle,
                 bmu_metric[branch*BM_W+:BM_W],
                 bmu_metric_q[0][branch*BM_W+:BM_W]
                 ));
      end
      void'(bmu_cycle_q.pop_front());
      void'(bmu_track_q.pop_front());
      void'(bmu_metric_q.pop_front());
    end else if (bmu_cycle_q.size() > 0 && bmu_cycle_q[0] == cycle) begin
      report($sformatf("branch metrics of track %0d missing at cycle %0d", bmu_track_q[0], cycle));
      void'(bmu_cycle_q.pop_front());
      void'(bmu_track_q.pop_front());
      void'(bmu_metric_q.pop_front());
    end
  endtask

  task automatic check_acs(int cycle);
    if (acs_valid) begin
      $fwrite(dump_acs, "%0d %0d %h %h %0d %0d %0d %0d\n", cycle, acs_track, acs_dec, acs_delta,
              acs_y, acs_flags, acs_best, acs_restart);
      acs_words++;
      if (acs_cycle_q.size() == 0 || acs_cycle_q[0] != cycle) begin
        report($sformatf("ACS word of track %0d at cycle %0d is not expected", acs_track, cycle));
        return;
      end
      checks++;
      if (acs_track !== acs_track_q[0][SLOT_W-1:0])
        report($sformatf(
               "ACS track %0d at cycle %0d, expected %0d", acs_track, cycle, acs_track_q[0]));
      if (acs_dec !== acs_dec_q[0])
        report($sformatf(
               "decisions %h of track %0d at cycle %0d, expected %h",
               acs_dec,
               acs_track,
               cycle,
               acs_dec_q[0]
               ));
      if (acs_delta !== acs_delta_q[0])
        report($sformatf(
               "deltas %h of track %0d at cycle %0d, expected %h",
               acs_delta,
               acs_track,
               cycle,
               acs_delta_q[0]
               ));
      if (acs_best !== acs_best_q[0])
        report($sformatf(
               "best state %0d of track %0d at cycle %0d, expected %0d",
               acs_best,
               acs_track,
               cycle,
               acs_best_q[0]
               ));
      if (acs_restart !== acs_restart_q[0])
        report($sformatf(
               "restart bit %b of track %0d at cycle %0d, expected %b",
               acs_restart,
               acs_track,
               cycle,
               acs_restart_q[0]
               ));
      if (acs_y !== acs_y_q[0] || acs_flags !== acs_flags_q[0])
        report($sformatf(
               "y/flags %0d/%0d of track %0d at cycle %0d, expected %0d/%0d",
               acs_y,
               acs_flags,
               acs_track,
               cycle,
               acs_y_q[0],
               acs_flags_q[0]
               ));
      void'(acs_cycle_q.pop_front());
      void'(acs_track_q.pop_front());
      void'(acs_dec_q.pop_front());
      void'(acs_delta_q.pop_front());
      void'(acs_y_q.pop_front());
      void'(acs_flags_q.pop_front());
      void'(acs_best_q.pop_front());
      void'(acs_restart_q.pop_front());
    end else if (acs_cycle_q.size() > 0 && acs_cycle_q[0] == cycle) begin
      report($sformatf("ACS word of track %0d missing at cycle %0d", acs_track_q[0], cycle));
      void'(acs_cycle_q.pop_front());
      void'(acs_track_q.pop_front());
      void'(acs_dec_q.pop_front());
      void'(acs_delta_q.pop_front());
      void'(acs_y_q.pop_front());
      void'(acs_flags_q.pop_front());
      void'(acs_best_q.pop_front());
      void'(acs_restart_q.pop_front());
    end
  endtask

  task automatic finish_run();
    if (bmu_cycle_q.size() != 0)
      report($sformatf("%0d branch-metric words never came", bmu_cycle_q.size()));
    if (acs_cycle_q.size() != 0) report($sformatf("%0d ACS words never came", acs_cycle_q.size()));
    if (bus_cycle.size() != 0 || pend_cycle >= 0) report("register requests left over");
    $fclose(dump_bmu);
    $fclose(dump_acs);
    $display("scenario %s: %0d branch-metric words, %0d ACS words, %0d register answers", scenario,
             bmu_words, acs_words, bus_acks);
    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0 && bmu_words > 0 && acs_words > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // Cycle c is the one ended by the edge at which the monitors read it, and
  // the drivers set the words of cycle c + 1 at that same edge.
  int clock_cycle = -RESET_CYCLES - 4;

  always @(posedge clk) begin
    int next;
    if (loaded) begin
      if (clock_cycle >= 0) begin
        check_bus(clock_cycle);
        check_bmu(clock_cycle);
        check_acs(clock_cycle);
      end
      next = clock_cycle + 1;
      if (next == RELEASE_CYCLE) rst_n <= 1'b1;
      eq_track <= next[SLOT_W-1:0];
      if (next >= 0 && next < num_cycles) begin
        eq_valid <= stim_valid[next];
        eq_y <= stim_y[next];
        eq_flags <= stim_flags[next];
        if (stim_track[next] != next[SLOT_W-1:0])
          report($sformatf("stimulus slot %0d in cycle %0d", stim_track[next], next));
      end else begin
        eq_valid <= 1'b0;
        eq_y <= '0;
        eq_flags <= '0;
      end
      if (next >= 0) begin
        apply_images(next);
        drive_bus(next);
      end
      clock_cycle = next;
      if (clock_cycle == num_cycles + DRAIN_CYCLES) finish_run();
    end
  end

  initial begin
    eq_valid = 1'b0;
    eq_track = '0;
    eq_y = '0;
    eq_flags = '0;
    lregs_trk_ctrl = '0;
    lregs_det_cfg = '0;
    lregs_det_target = '0;
    lregs_ctx_reset = '0;
    lregs_ureg_req = 1'b0;
    lregs_ureg_write = 1'b0;
    lregs_ureg_track = '0;
    lregs_ureg_addr = '0;
    lregs_ureg_wdata = '0;
    if (!$value$plusargs("casedir=%s", casedir)) begin
      $display("ERROR: +casedir is missing");
      $display("TEST FAILED");
      $finish;
    end
    if (!$value$plusargs("scenario=%s", scenario)) begin
      $display("ERROR: +scenario is missing");
      $display("TEST FAILED");
      $finish;
    end
    load_case();
    loaded = 1'b1;
  end

  // watchdog
  initial begin
    wait (loaded);
    repeat (num_cycles + RESET_CYCLES + DRAIN_CYCLES + WATCHDOG_MARGIN) @(posedge clk);
    $display("ERROR: watchdog expired in cycle %0d", clock_cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
