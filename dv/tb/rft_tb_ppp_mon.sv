// Post-processor output words and events of one lane, dumped for the model

module rft_tb_ppp_mon #(
    parameter integer LANE = 0
) (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          valid,
    input logic   [ 1:0] track,
    input logic          hard,
    input logic   [ 3:0] rel,
    input logic   [ 3:0] flags,
    input logic   [ 5:0] bitpos,
    input logic   [11:0] row,
    input logic   [ 2:0] seg_flags,
    input logic   [ 1:0] parity,
    input logic   [15:0] event_bits,
    input logic   [ 1:0] event_track
);
  int    fd_words;
  int    fd_events;
  string case_dir;
  string dump_text;

  initial begin
    fd_words  = 0;
    fd_events = 0;
    if (!$value$plusargs("casedir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("dump=%s", dump_text)) dump_text = "1";
    if (dump_text != "0") begin
      fd_words  = $fopen($sformatf("%s/ppp_l%0d.txt", case_dir, LANE), "w");
      fd_events = $fopen($sformatf("%s/ppp_events_l%0d.txt", case_dir, LANE), "w");
    end
  end

  always @(posedge clk) begin
    if (rst_n && valid && fd_words != 0)
      $fdisplay(
          fd_words,
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d",
          cycle,
          track,
          hard,
          rel,
          flags,
          bitpos,
          row,
          seg_flags,
          parity
      );
    if (rst_n && fd_events != 0)
      for (int code = 0; code < 16; code++)
      if (event_bits[code]) $fdisplay(fd_events, "%0d ppp %0d %0d", cycle, event_track, code);
  end

  final begin
    if (fd_words != 0) $fclose(fd_words);
    if (fd_events != 0) $fclose(fd_events);
  end
endmodule
