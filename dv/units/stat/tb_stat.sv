// Unit testbench of the statistics engine with the detector's parameter store
module tb_stat;

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  parameter int TRACKS_PER_LANE = 4;

  localparam int TPL = TRACKS_PER_LANE;
  localparam int REG_W = 32;
  localparam int CTX_IDX_W = 4;
  localparam int WEIGHT_W = WMANT_W + WSHIFT_W;
  localparam int MOM_W = 210;
  localparam int RESET_CYCLES = 6;
  localparam int DRAIN_CYCLES = 40;
  localparam int MAX_CYCLES = 400000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle;
  logic running;

  always #1 clk = ~clk;

  // decision words and register images
  // register bus of the main store
  logic                        ureg_req;
  logic [          SLOT_W-1:0] ureg_track;
  logic [       REG_OFS_W-1:0] ureg_addr;
  logic [           REG_W-1:0] ureg_wdata;
  logic                        frm_valid;
  logic [          SLOT_W-1:0] frm_track;
  logic                        frm_bit;
  logic [             Y_W-1:0] frm_y;
  logic [          FLAG_W-1:0] frm_flags;
  logic                        frm_train;
  logic                        frm_train_bit;
  logic                        frm_hold;
  logic [          SLOT_W-1:0] eq_track;
  logic [       TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [       TPL*REG_W-1:0] lregs_det_cfg;
  logic [       TPL*REG_W-1:0] lregs_det_target;
  logic [       TPL*REG_W-1:0] lregs_stat_cfg;
  logic [             TPL-1:0] lregs_ctx_reset;

  // engine and store
  logic [       CTX_IDX_W-1:0] stat_rd_ctx;
  logic [       TPL*REG_W-1:0] stat_target;
  logic                        stat_ps_we;
  logic [          SLOT_W-1:0] stat_ps_track;
  logic [       CTX_IDX_W-1:0] stat_ps_ctx;
  logic [          PRED_W-1:0] stat_ps_p1;
  logic [          PRED_W-1:0] stat_ps_p2;
  logic [           ADD_W-1:0] stat_ps_add;
  logic [        WEIGHT_W-1:0] stat_ps_weight;
  logic [            TB_W-1:0] stat_ps_tb0;
  logic [            TB_W-1:0] stat_ps_tb1;
  logic [           EVT_W-1:0] stat_event;
  logic [          SLOT_W-1:0] stat_event_track;
  logic [          PRED_W-1:0] pstore_stat_p1;
  logic [          PRED_W-1:0] pstore_stat_p2;
  logic [           ADD_W-1:0] pstore_stat_add;
  logic [        WEIGHT_W-1:0] pstore_stat_weight;
  logic [            TB_W-1:0] pstore_stat_tb0;
  logic [            TB_W-1:0] pstore_stat_tb1;
  logic                        pstore_reg_ack;
  logic [           REG_W-1:0] pstore_reg_rdata;
  logic [NUM_CTX*2*PRED_W-1:0] pstore_pred_s0;
  logic [ NUM_BRANCH*TB_W-1:0] pstore_tb_s1;
  logic [NUM_CTX*WEIGHT_W-1:0] pstore_weight_s2;
  logic [   NUM_CTX*ADD_W-1:0] pstore_add_s3;

  rft_stat #(
      .TRACKS_PER_LANE(TPL)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .frm_valid(frm_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_y(frm_y),
      .frm_flags(frm_flags),
      .frm_train(frm_train),
      .frm_train_bit(frm_train_bit),
      .frm_hold(frm_hold),
      .eq_track(eq_track),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_target(lregs_det_target),
      .lregs_stat_cfg(lregs_stat_cfg),
      .lregs_ctx_reset(lregs_ctx_reset),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .stat_rd_ctx(stat_rd_ctx),
      .stat_target(stat_target),
      .stat_ps_we(stat_ps_we),
      .stat_ps_track(stat_ps_track),
      .stat_ps_ctx(stat_ps_ctx),
      .stat_ps_p1(stat_ps_p1),
      .stat_ps_p2(stat_ps_p2),
      .stat_ps_add(stat_ps_add),
      .stat_ps_weight(stat_ps_weight),
      .stat_ps_tb0(stat_ps_tb0),
      .stat_ps_tb1(stat_ps_tb1),
      .stat_event(stat_event),
      .stat_event_track(stat_event_track)
  );

  // The store sees the engine's target, as in the lane.
  rft_sova_pstore #(
      .TRACKS_PER_LANE(TPL)
  ) u_pstore (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(stat_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .lregs_ureg_req(ureg_req),
      .lregs_ureg_write(1'b1),
      .lregs_ureg_track(ureg_track),
      .lregs_ureg_addr(ureg_addr),
      .lregs_ureg_wdata(ureg_wdata),
      .pstore_reg_ack(pstore_reg_ack),
      .pstore_reg_rdata(pstore_reg_rdata),
      .upd_valid(stat_ps_we),
      .upd_track(stat_ps_track),
      .upd_ctx(stat_ps_ctx),
      .upd_p1(stat_ps_p1),
      .upd_p2(stat_ps_p2),
      .upd_add(stat_ps_add),
      .upd_weight(stat_ps_weight),
      .upd_tb0(stat_ps_tb0),
      .upd_tb1(stat_ps_tb1),
      .stat_rd_ctx(stat_rd_ctx),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .pstore_pred_s0(pstore_pred_s0),
      .pstore_tb_s1(pstore_tb_s1),
      .pstore_weight_s2(pstore_weight_s2),
      .pstore_add_s3(pstore_add_s3)
  );

  // Register commits of the main store: six stage writes in the cycles
  // before the commit request, one request per cycle. Commits go to tracks
  // other than 0, so the twin below sees none of them.
  localparam int MAX_COMMITS = 4096;
  localparam int STAGE_WRITES = 6;
  int                   commit_count;
  int                   commit_cycle [   MAX_COMMITS];
  int                   commit_track [   MAX_COMMITS];
  int                   commit_value [   MAX_COMMITS] [STAGE_WRITES+1];
  logic [REG_OFS_W-1:0] commit_addr  [STAGE_WRITES+1];

  initial begin
    commit_addr[0] = R_DET_STAGE_P1;
    commit_addr[1] = R_DET_STAGE_P2;
    commit_addr[2] = R_DET_STAGE_ADD;
    commit_addr[3] = R_DET_STAGE_WEIGHT;
    commit_addr[4] = R_DET_STAGE_TB0;
    commit_addr[5] = R_DET_STAGE_TB1;
    commit_addr[6] = R_DET_COMMIT;
  end

  always @(posedge clk) begin
    ureg_req   <= 1'b0;
    ureg_track <= '0;
    ureg_addr  <= '0;
    ureg_wdata <= '0;
    if (running) begin
      for (int index = 0; index < commit_count; index++) begin
        for (int step = 0; step <= STAGE_WRITES; step++) begin
          if (cycle == commit_cycle[index] - STAGE_WRITES + step) begin
            ureg_req   <= 1'b1;
            ureg_track <= SLOT_W'(commit_track[index]);
            ureg_addr  <= commit_addr[step];
            ureg_wdata <= commit_value[index][step];
          end
        end
      end
    end
  end

  // STAT_CFG is applied in cycle 0, so the engine starts from DET_TARGET
  logic [       TPL*REG_W-1:0] stat_cfg_image;

  // A twin engine and store see only track 0's words and none of the other
  // tracks' words or resets. Track 0 must come out the same in both, which
  // checks that the shared memory and solver keep the tracks apart.
  logic                        twin_valid;
  logic [             TPL-1:0] twin_ctx_reset;
  logic [       CTX_IDX_W-1:0] twin_rd_ctx;
  logic [       TPL*REG_W-1:0] twin_target;
  logic                        twin_ps_we;
  logic [          SLOT_W-1:0] twin_ps_track;
  logic [       CTX_IDX_W-1:0] twin_ps_ctx;
  logic [          PRED_W-1:0] twin_ps_p1;
  logic [          PRED_W-1:0] twin_ps_p2;
  logic [           ADD_W-1:0] twin_ps_add;
  logic [        WEIGHT_W-1:0] twin_ps_weight;
  logic [            TB_W-1:0] twin_ps_tb0;
  logic [            TB_W-1:0] twin_ps_tb1;
  logic [           EVT_W-1:0] twin_event;
  logic [          SLOT_W-1:0] twin_event_track;
  logic [          PRED_W-1:0] twin_rb_p1;
  logic [          PRED_W-1:0] twin_rb_p2;
  logic [           ADD_W-1:0] twin_rb_add;
  logic [        WEIGHT_W-1:0] twin_rb_weight;
  logic [            TB_W-1:0] twin_rb_tb0;
  logic [            TB_W-1:0] twin_rb_tb1;
  logic                        twin_ack;
  logic [           REG_W-1:0] twin_rdata;
  logic [NUM_CTX*2*PRED_W-1:0] twin_pred_s0;
  logic [ NUM_BRANCH*TB_W-1:0] twin_tb_s1;
  logic [NUM_CTX*WEIGHT_W-1:0] twin_weight_s2;
  logic [   NUM_CTX*ADD_W-1:0] twin_add_s3;

  rft_stat #(
      .TRACKS_PER_LANE(TPL)
  ) u_twin (
      .clk(clk),
      .rst_n(rst_n),
      .frm_valid(twin_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_y(frm_y),
      .frm_flags(frm_flags),
      .frm_train(frm_train),
      .frm_train_bit(frm_train_bit),
      .frm_hold(frm_hold),
      .eq_track(eq_track),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_target(lregs_det_target),
      .lregs_stat_cfg(lregs_stat_cfg),
      .lregs_ctx_reset(twin_ctx_reset),
      .pstore_stat_p1(twin_rb_p1),
      .pstore_stat_p2(twin_rb_p2),
      .pstore_stat_add(twin_rb_add),
      .pstore_stat_weight(twin_rb_weight),
      .pstore_stat_tb0(twin_rb_tb0),
      .pstore_stat_tb1(twin_rb_tb1),
      .stat_rd_ctx(twin_rd_ctx),
      .stat_target(twin_target),
      .stat_ps_we(twin_ps_we),
      .stat_ps_track(twin_ps_track),
      .stat_ps_ctx(twin_ps_ctx),
      .stat_ps_p1(twin_ps_p1),
      .stat_ps_p2(twin_ps_p2),
      .stat_ps_add(twin_ps_add),
      .stat_ps_weight(twin_ps_weight),
      .stat_ps_tb0(twin_ps_tb0),
      .stat_ps_tb1(twin_ps_tb1),
      .stat_event(twin_event),
      .stat_event_track(twin_event_track)
  );

  rft_sova_pstore #(
      .TRACKS_PER_LANE(TPL)
  ) u_twin_pstore (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(twin_target),
      .lregs_ctx_reset(twin_ctx_reset),
      .lregs_ureg_req(1'b0),
      .lregs_ureg_write(1'b0),
      .lregs_ureg_track({SLOT_W{1'b0}}),
      .lregs_ureg_addr({REG_OFS_W{1'b0}}),
      .lregs_ureg_wdata({REG_W{1'b0}}),
      .pstore_reg_ack(twin_ack),
      .pstore_reg_rdata(twin_rdata),
      .upd_valid(twin_ps_we),
      .upd_track(twin_ps_track),
      .upd_ctx(twin_ps_ctx),
      .upd_p1(twin_ps_p1),
      .upd_p2(twin_ps_p2),
      .upd_add(twin_ps_add),
      .upd_weight(twin_ps_weight),
      .upd_tb0(twin_ps_tb0),
      .upd_tb1(twin_ps_tb1),
      .stat_rd_ctx(twin_rd_ctx),
      .pstore_stat_p1(twin_rb_p1),
      .pstore_stat_p2(twin_rb_p2),
      .pstore_stat_add(twin_rb_add),
      .pstore_stat_weight(twin_rb_weight),
      .pstore_stat_tb0(twin_rb_tb0),
      .pstore_stat_tb1(twin_rb_tb1),
      .pstore_pred_s0(twin_pred_s0),
      .pstore_tb_s1(twin_tb_s1),
      .pstore_weight_s2(twin_weight_s2),
      .pstore_add_s3(twin_add_s3)
  );

  assign twin_valid = frm_valid && (frm_track == '0);
  assign twin_ctx_reset = lregs_ctx_reset & TPL'(1);

  // track 0 of both engines, compared every cycle
  int   twin_errors;
  int   twin_writes;
  logic main_write0;
  logic twin_write0;

  assign main_write0 = stat_ps_we && (stat_ps_track == '0);
  assign twin_write0 = twin_ps_we && (twin_ps_track == '0);

  always @(negedge clk) begin
    if (running && rst_n) begin
      if (main_write0) twin_writes++;
      if (main_write0 != twin_write0 || (main_write0 &&
          {stat_ps_ctx, stat_ps_p1, stat_ps_p2, stat_ps_add, stat_ps_weight, stat_ps_tb0, stat_ps_tb1} !=
          {twin_ps_ctx, twin_ps_p1, twin_ps_p2, twin_ps_add, twin_ps_weight, twin_ps_tb0, twin_ps_tb1}) ||
          stat_target[REG_W-1:0] != twin_target[REG_W-1:0] ||
          ((stat_event != '0 && stat_event_track == '0) != (twin_event != '0 && twin_event_track == '0)))
      begin
        if (twin_errors < 10)
          $display(
              "ERROR cycle %0d: track 0 differs from the twin that carries track 0 alone", cycle - 1
          );
        twin_errors++;
      end
    end
  end

  // stimulus, one line per cycle
  int unsigned stim_cycles;
  logic [31:0] stim_word[];
  logic [31:0] stim_reset[];

  string folder;

  task automatic load_files();
    int fd;
    int code;
    logic [31:0] ctrl, target, cfg, det_cfg;
    string casedir;
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "tb_stat: +scenario is missing");
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    folder = {casedir, "/", scenario};
    fd = $fopen({folder, "/regs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_stat: regs.txt is missing");
    for (int trk = 0; trk < TPL; trk++) begin
      code = $fscanf(fd, "%h %h %h %h", ctrl, target, cfg, det_cfg);
      if (code != 4) $fatal(1, "tb_stat: regs.txt line %0d is not four words", trk);
      lregs_trk_ctrl[trk*REG_W+:REG_W] = ctrl;
      lregs_det_target[trk*REG_W+:REG_W] = target;
      stat_cfg_image[trk*REG_W+:REG_W] = cfg;
      lregs_det_cfg[trk*REG_W+:REG_W] = det_cfg;
    end
    $fclose(fd);
    fd = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_stat: stim.txt is missing");
    code = $fscanf(fd, "%d", stim_cycles);
    if (code != 1 || stim_cycles == 0 || stim_cycles > MAX_CYCLES)
      $fatal(1, "tb_stat: bad cycle count in stim.txt");
    stim_word  = new[stim_cycles];
    stim_reset = new[stim_cycles];
    for (int cyc = 0; cyc < stim_cycles; cyc++) begin
      code = $fscanf(fd, "%h %h", stim_word[cyc], stim_reset[cyc]);
      if (code != 2) $fatal(1, "tb_stat: stim.txt line %0d is not two words", cyc);
    end
    $fclose(fd);
    commit_count = 0;
    fd = $fopen({folder, "/commits.txt"}, "r");
    if (fd != 0) begin
      code = $fscanf(fd, "%d", commit_count);
      if (code != 1 || commit_count > MAX_COMMITS) $fatal(1, "tb_stat: bad count in commits.txt");
      for (int index = 0; index < commit_count; index++) begin
        code = $fscanf(fd, "%d %d", commit_cycle[index], commit_track[index]);
        if (code != 2 || commit_track[index] == 0 || commit_track[index] >= TPL)
          $fatal(1, "tb_stat: commits.txt line %0d is bad", index);
        for (int step = 0; step <= STAGE_WRITES; step++) begin
          code = $fscanf(fd, "%d", commit_value[index][step]);
          if (code != 1) $fatal(1, "tb_stat: commits.txt line %0d is short", index);
        end
      end
      $fclose(fd);
    end
  endtask

  // Word layout: valid 0, track 2:1, bit 3, freeze 4, train 5, train bit 6,
  // hold 7, y 15:8.

  always @(posedge clk) begin
    if (running) begin
      if (cycle < stim_cycles) begin
        frm_valid <= stim_word[cycle][0];
        frm_track <= stim_word[cycle][2:1];
        frm_bit <= stim_word[cycle][3];
        frm_flags <= {FLAG_W{1'b0}} | (FLAG_W'(stim_word[cycle][4]) << FLAG_FREEZE);
        frm_train <= stim_word[cycle][5];
        frm_train_bit <= stim_word[cycle][6];
        frm_hold <= stim_word[cycle][7];
        frm_y <= stim_word[cycle][15:8];
        lregs_ctx_reset <= stim_reset[cycle][TPL-1:0];
      end else begin
        frm_valid <= 1'b0;
        lregs_ctx_reset <= '0;
      end
      eq_track <= SLOT_W'(cycle);
      lregs_stat_cfg <= stat_cfg_image;
      cycle <= cycle + 1;
    end
  end

  // Records, sampled in the middle of each cycle
  int dump;
  logic [TPL*REG_W-1:0] target_seen;

  always @(negedge clk) begin
    if (running && cycle > 0) begin
      if (u_stat.stat_write_p5)
        $fdisplay(
            dump,
            "W %0d %0d %0d %0d %h",
            cycle - 1,
            u_stat.stat_track_p5,
            u_stat.stat_ctx_p5,
            u_stat.stat_count_p5,
            u_stat.stat_mom_p5
        );
      if (u_stat.solve_take)
        $fdisplay(
            dump,
            "J %0d %0d 0 %0d %h",
            cycle - 1,
            u_stat.solve_track,
            u_stat.stat_turn_ctx,
            u_stat.stat_turn_mom
        );
      if (u_stat.solve_refresh_read)
        $fdisplay(
            dump, "J %0d %0d 1 %0d 0", cycle - 1, u_stat.solve_track, u_stat.u_solve.refresh_ctx
        );
      if (stat_ps_we)
        $fdisplay(
            dump,
            "P %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle - 1,
            stat_ps_track,
            stat_ps_ctx,
            $signed(
                stat_ps_p1
            ),
            $signed(
                stat_ps_p2
            ),
            stat_ps_add,
            stat_ps_weight,
            $signed(
                stat_ps_tb0
            ),
            $signed(
                stat_ps_tb1
            )
        );
      if (stat_event != '0)
        $fdisplay(dump, "E %0d %0d %h", cycle - 1, stat_event_track, stat_event);
      for (int trk = 0; trk < TPL; trk++) begin
        if (stat_target[trk*REG_W+:REG_W] != target_seen[trk*REG_W+:REG_W])
          $fdisplay(dump, "T %0d %0d %h", cycle - 1, trk, stat_target[trk*REG_W+:REG_W]);
      end
      target_seen <= stat_target;
    end
  end

  initial begin
    frm_valid = 1'b0;
    frm_track = '0;
    frm_bit = 1'b0;
    frm_y = '0;
    frm_flags = '0;
    frm_train = 1'b0;
    frm_train_bit = 1'b0;
    frm_hold = 1'b0;
    eq_track = '0;
    lregs_ctx_reset = '0;
    lregs_stat_cfg = '0;
    cycle = 0;
    running = 1'b0;
    load_files();
    dump = $fopen({folder, "/dump.txt"}, "w");
    if (dump == 0) $fatal(1, "tb_stat: cannot write dump.txt");
    $fdisplay(dump, "TRACKS %0d", TPL);
    for (int trk = 0; trk < TPL; trk++) begin
      $fdisplay(dump, "T 0 %0d %h", trk, lregs_det_target[trk*REG_W+:REG_W]);
    end
    target_seen = lregs_det_target;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    running = 1'b1;
    wait (cycle == stim_cycles + DRAIN_CYCLES + 1);
    @(negedge clk);
    $fdisplay(dump, "END %0d", cycle);
    $fclose(dump);
    // The records are compared with the model after the run.
    $display("tb_stat: %0d cycles run, records in %s/dump.txt", cycle, folder);
    $display("tb_stat: %0d store writes of track 0, %0d differences from the twin", twin_writes,
             twin_errors);
    if (twin_errors != 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
