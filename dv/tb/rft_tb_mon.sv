// Stream monitors that dump a lane's internal words for the reference model

module rft_tb_word_mon #(
    parameter string  NAME  = "fe",
    parameter integer LANE  = 0,
    parameter integer WIDTH = 10
) (
    input logic               clk,
    input logic               rst_n,
    input longint             cycle,
    input logic               valid,
    input logic   [      1:0] track,
    input logic   [WIDTH-1:0] value,
    input logic   [      3:0] flags
);
  int    fd;
  string case_dir;
  string dump_text;

  initial begin
    fd = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/%s_l%0d.txt", case_dir, NAME, LANE), "w");
  end

  always @(posedge clk) begin
    if (rst_n && valid && fd != 0)
      $fdisplay(fd, "%0d %0d %0d %0d", cycle, track, $signed(value), flags);
  end

  final if (fd != 0) $fclose(fd);
endmodule

module rft_tb_bmu_mon #(
    parameter integer LANE = 0,
    parameter integer BM_W = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input longint               cycle,
    input logic                 valid,
    input logic   [        1:0] track,
    input logic   [32*BM_W-1:0] metric
);
  int    fd;
  string case_dir;
  string dump_text;

  initial begin
    fd = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/bmu_l%0d.txt", case_dir, LANE), "w");
  end

  always @(posedge clk) begin
    string line;
    if (rst_n && valid && fd != 0) begin
      line = $sformatf("%0d %0d", cycle, track);
      for (int b = 0; b < 32; b++) line = {line, $sformatf(" %0d", metric[b*BM_W+:BM_W])};
      $fdisplay(fd, "%s", line);
    end
  end

  final if (fd != 0) $fclose(fd);
endmodule

// Detector output: dumped, and kept per track for comparisons across runs
module rft_tb_dec_mon #(
    parameter integer LANE = 0,
    parameter integer TRACKS_PER_LANE = 4
) (
    input logic         clk,
    input logic         rst_n,
    input longint       cycle,
    input logic         valid,
    input logic   [1:0] track,
    input logic         hard,
    input logic   [3:0] rel,
    input logic   [7:0] y,
    input logic   [3:0] flags
);
  import rft_tb_pkg::*;

  int    fd;
  string case_dir;
  string dump_text;

  initial begin
    fd = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/dec_l%0d.txt", case_dir, LANE), "w");
  end

  always @(posedge clk) begin
    if (rst_n && valid) begin
      if (fd != 0)
        $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", cycle, track, hard, rel, $signed(y), flags);
      decision_log[LANE*TRACKS_PER_LANE+int'(track)].push_back({15'h0, hard, rel, y, flags});
    end
  end

  final if (fd != 0) $fclose(fd);
endmodule

// Events of the front end, timing recovery and framing, one line per event
module rft_tb_event_mon #(
    parameter integer LANE = 0
) (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic   [15:0] fe_event,
    input logic   [ 1:0] fe_track,
    input logic   [15:0] itr_event,
    input logic   [ 1:0] itr_track,
    input logic   [15:0] frm_event,
    input logic   [ 1:0] frm_track
);
  int    fd;
  string case_dir;
  string dump_text;

  initial begin
    fd = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/events_l%0d.txt", case_dir, LANE), "w");
  end

  always @(posedge clk) begin
    if (rst_n && fd != 0) begin
      for (int code = 0; code < 16; code++) begin
        if (fe_event[code]) $fdisplay(fd, "%0d fe %0d %0d", cycle, fe_track, code);
        if (itr_event[code]) $fdisplay(fd, "%0d itr %0d %0d", cycle, itr_track, code);
        if (frm_event[code]) $fdisplay(fd, "%0d frm %0d %0d", cycle, frm_track, code);
      end
    end
  end

  final if (fd != 0) $fclose(fd);
endmodule

// Tentative detector words: decision, y, ideal value and flags
module rft_tb_tdet_mon #(
    parameter integer LANE = 0
) (
    input logic         clk,
    input logic         rst_n,
    input longint       cycle,
    input logic         valid,
    input logic   [1:0] track,
    input logic         decision,
    input logic   [7:0] y,
    input logic   [9:0] s,
    input logic   [3:0] flags
);
  int    fd;
  string case_dir;
  string dump_text;

  initial begin
    fd = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/tdet_l%0d.txt", case_dir, LANE), "w");
  end

  always @(posedge clk) begin
    if (rst_n && valid && fd != 0)
      $fdisplay(
          fd, "%0d %0d %0d %0d %0d %0d", cycle, track, decision, $signed(y), $signed(s), flags
      );
  end

  final if (fd != 0) $fclose(fd);
endmodule

// Per-track loop state of a lane, one line whenever a track's value changes
module rft_tb_state_mon #(
    parameter string  NAME  = "freq",
    parameter integer LANE  = 0,
    parameter integer TPL   = 4,
    parameter integer WIDTH = 24
) (
    input logic                   clk,
    input logic                   rst_n,
    input longint                 cycle,
    input logic   [TPL*WIDTH-1:0] state
);
  int                fd;
  string             case_dir;
  string             dump_text;
  logic  [WIDTH-1:0] last      [TPL];

  initial begin
    fd = 0;
    foreach (last[i]) last[i] = '0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") fd = $fopen($sformatf("%s/%s_l%0d.txt", case_dir, NAME, LANE), "w");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (last[i]) last[i] <= '0;
    end else begin
      for (int slot = 0; slot < TPL; slot++) begin
        if (state[slot*WIDTH+:WIDTH] !== last[slot]) begin
          if (fd != 0) $fdisplay(fd, "%0d %0d %0d", cycle, slot, state[slot*WIDTH+:WIDTH]);
          last[slot] <= state[slot*WIDTH+:WIDTH];
        end
      end
    end
  end

  final if (fd != 0) $fclose(fd);
endmodule
