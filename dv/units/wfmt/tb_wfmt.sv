// Write formatter testbench: replays a case folder and dumps every handshake,
// ready cycle, bus cell, gate change and event for the model check
`timescale 1ns / 1ps

module tb_wfmt #(
    parameter int TRACKS_PER_LANE = 4
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int REG_W = 32;
  localparam int WRITE_EN = 4;
  localparam int MAX_BYTES = 4096;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic                 clk;
  logic                 rst_n;
  logic [    TPL*8-1:0] wr_tdata;
  logic [      TPL-1:0] wr_tvalid;
  logic [      TPL-1:0] wr_tready;
  logic [      TPL-1:0] wr_tlast;
  logic [TPL*REG_W-1:0] lregs_trk_ctrl;
  logic [      TPL-1:0] lregs_sector_arm;
  logic [TPL*REG_W-1:0] lregs_sync_pattern;
  logic [TPL*REG_W-1:0] lregs_sync_cfg;
  logic [TPL*REG_W-1:0] lregs_resync_pattern;
  logic [TPL*REG_W-1:0] lregs_resync_cfg;
  logic [TPL*REG_W-1:0] lregs_sector_cfg;
  logic [TPL*REG_W-1:0] lregs_wr_cfg;
  logic [TPL*REG_W-1:0] lregs_wr_period;
  logic                 wb_strobe;
  logic [          1:0] wb_track;
  logic                 wb_nrz;
  logic [          2:0] wb_precomp;
  logic [      TPL-1:0] wb_gate;
  logic [         15:0] wfmt_event;
  logic [          1:0] wfmt_event_track;

  rft_wfmt #(
      .TRACKS_PER_LANE(TPL)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tdata(wr_tdata),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tlast(wr_tlast),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_sector_arm(lregs_sector_arm),
      .lregs_sync_pattern(lregs_sync_pattern),
      .lregs_sync_cfg(lregs_sync_cfg),
      .lregs_resync_pattern(lregs_resync_pattern),
      .lregs_resync_cfg(lregs_resync_cfg),
      .lregs_sector_cfg(lregs_sector_cfg),
      .lregs_wr_cfg(lregs_wr_cfg),
      .lregs_wr_period(lregs_wr_period),
      .wb_strobe(wb_strobe),
      .wb_track(wb_track),
      .wb_nrz(wb_nrz),
      .wb_precomp(wb_precomp),
      .wb_gate(wb_gate),
      .wfmt_event(wfmt_event),
      .wfmt_event_track(wfmt_event_track)
  );

  // case
  string       casedir;
  int          cycles;
  int          start_cycle[TPL];
  int          arm_cycle  [TPL];
  int          stop_cycle [TPL];
  int          byte_count [TPL];
  logic  [7:0] byte_data  [TPL] [MAX_BYTES];
  logic        byte_last  [TPL] [MAX_BYTES];
  int          byte_time  [TPL] [MAX_BYTES];
  int          next_byte  [TPL];
  int          cycle;
  int          dump;
  logic  [4:0] prev_gate;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  task automatic read_case();
    int file;
    int track;
    int words;
    logic [31:0] value[9];
    int data, last, time_value;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    file = $fopen({casedir, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "no config.txt in %s", casedir);
    words = $fscanf(file, "%d\n", cycles);
    for (int t = 0; t < TPL; t++) begin
      words = $fscanf(
          file,
          "%d %h %h %h %h %h %h %h %d %d %d\n",
          track,
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          start_cycle[t],
          arm_cycle[t],
          stop_cycle[t]
      );
      if (words != 11 || track != t) $fatal(1, "config line of track %0d", t);
      lregs_wr_period[REG_W*t+:REG_W] = value[0];
      lregs_wr_cfg[REG_W*t+:REG_W] = value[1];
      lregs_sync_pattern[REG_W*t+:REG_W] = value[2];
      lregs_sync_cfg[REG_W*t+:REG_W] = value[3];
      lregs_resync_pattern[REG_W*t+:REG_W] = value[4];
      lregs_resync_cfg[REG_W*t+:REG_W] = value[5];
      lregs_sector_cfg[REG_W*t+:REG_W] = value[6];
    end
    $fclose(file);
    for (int t = 0; t < TPL; t++) begin
      file = $fopen($sformatf("%s/bytes_%0d.txt", casedir, t), "r");
      if (file == 0) $fatal(1, "no bytes_%0d.txt", t);
      byte_count[t] = 0;
      while ($fscanf(
          file, "%h %d %d\n", data, last, time_value
      ) == 3) begin
        byte_data[t][byte_count[t]] = 8'(data);
        byte_last[t][byte_count[t]] = 1'(last);
        byte_time[t][byte_count[t]] = time_value;
        byte_count[t]++;
      end
      $fclose(file);
    end
  endtask

  // inputs of cycle c change at its falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        lregs_trk_ctrl[REG_W*t+WRITE_EN] <= (cycle >= start_cycle[t]) &&
            (stop_cycle[t] < 0 || cycle < stop_cycle[t]);
        lregs_sector_arm[t] <= (cycle == arm_cycle[t]);
        if (next_byte[t] < byte_count[t] && cycle >= byte_time[t][next_byte[t]]) begin
          wr_tvalid[t] <= 1'b1;
          wr_tdata[8*t+:8] <= byte_data[t][next_byte[t]];
          wr_tlast[t] <= byte_last[t][next_byte[t]];
        end else begin
          wr_tvalid[t] <= 1'b0;
          wr_tdata[8*t+:8] <= 8'h00;
          wr_tlast[t] <= 1'b0;
        end
      end
    end
  end

  // dump of cycle c, taken at the edge that ends it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        if (wr_tready[t]) $fdisplay(dump, "ready %0d %0d", cycle, t);
        if (wr_tvalid[t] && wr_tready[t]) begin
          $fdisplay(dump, "take %0d %0d %02h %0d", cycle, t, wr_tdata[8*t+:8], wr_tlast[t]);
          next_byte[t] <= next_byte[t] + 1;
        end
        if (wb_gate[t] != prev_gate[t]) $fdisplay(dump, "gate %0d %0d %0d", cycle, t, wb_gate[t]);
      end
      prev_gate <= 5'(wb_gate);
      if (wb_track != 2'(cycle)) $error("writer bus slot %0d in cycle %0d", wb_track, cycle);
      if (wb_strobe) $fdisplay(dump, "cell %0d %0d %0d %0d", cycle, wb_track, wb_nrz, wb_precomp);
      if (wfmt_event != 0) begin
        $fdisplay(dump, "event %0d %0d %04h", cycle, wfmt_event_track, wfmt_event);
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    wr_tvalid = '0;
    wr_tdata = '0;
    wr_tlast = '0;
    lregs_trk_ctrl = '0;
    lregs_sector_arm = '0;
    lregs_sync_pattern = '0;
    lregs_sync_cfg = '0;
    lregs_resync_pattern = '0;
    lregs_resync_cfg = '0;
    lregs_sector_cfg = '0;
    lregs_wr_cfg = '0;
    lregs_wr_period = '0;
    cycle = 0;
    prev_gate = '0;
    for (int t = 0; t < TPL; t++) next_byte[t] = 0;
    read_case();
    dump = $fopen({casedir, "/wfmt_dump.txt"}, "w");
    for (int t = 0; t < TPL; t++) begin
      $fdisplay(dump, "start %0d %0d %0d %0d", t, start_cycle[t], arm_cycle[t], stop_cycle[t]);
    end
    repeat (5) @(posedge clk);
    #(0.1);
    // no transfer while in reset
    if (wr_tready != 0 || wb_strobe || wb_gate != 0) $error("outputs active in reset");
    rst_n = 1'b1;
    while (cycle < cycles) @(posedge clk);
    $fclose(dump);
    $display("TEST PASSED (dump written, the model check follows)");
    $finish;
  end

endmodule
