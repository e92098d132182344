// Gain and AFE control bus rules, bound to rft_agc
module rft_chk_agc #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fe_valid,
    input logic [                   1:0] fe_track,
    input logic [                   9:0] fe_sample,
    input logic [                   3:0] fe_flags,
    input logic [                   7:0] fe_ofs_code,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_agc_cfg,
    input logic                          agc_valid,
    input logic [                   1:0] agc_track,
    input logic [                   9:0] agc_sample,
    input logic [                   3:0] agc_flags,
    input logic                          afe_valid,
    input logic [                   1:0] afe_track,
    input logic [                   7:0] afe_vga,
    input logic [                   7:0] afe_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TPL = TRACKS_PER_LANE;

  // Reference of the bus rule: last codes sent, first slot after reset, and
  // ENABLE as seen in the previous slot of each track.
  logic [VGA_W+OFS_W-1:0] chk_sent[TPL];
  logic [TPL-1:0] chk_fresh;
  logic [TPL-1:0] chk_enabled;
  logic chk_send;
  logic [VGA_W-1:0] chk_vga;
  logic [X_W-1:0] chk_sample;
  logic chk_enable_now;

  function automatic logic [X_W-1:0] fine_gain(input logic signed [X_W-1:0] sample,
                                               input logic [9:0] gain);
    longint scaled;
    scaled = (longint'(sample) * longint'(gain) + 128) >>> 8;
    if (scaled > 511) scaled = 511;
    if (scaled < -512) scaled = -512;
    return X_W'(scaled);
  endfunction

  always_comb begin
    chk_send = 1'b0;
    chk_vga = '0;
    chk_enable_now = 1'b0;
    chk_sample = '0;
    if (32'(fe_track) < TPL) begin
      chk_vga = lregs_agc_cfg[32*fe_track+16+:VGA_W];
      chk_enable_now = lregs_trk_ctrl[32*fe_track];
      chk_send = chk_fresh[fe_track] || (chk_enable_now && !chk_enabled[fe_track]) ||
          chk_sent[fe_track] != {chk_vga, fe_ofs_code};
      chk_sample = fine_gain(fe_sample, lregs_agc_cfg[32*fe_track+:10]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_fresh   <= '1;
      chk_enabled <= '0;
      for (int k = 0; k < TPL; k++) chk_sent[k] <= '0;
    end else if (32'(fe_track) < TPL) begin
      chk_fresh[fe_track]   <= 1'b0;
      chk_enabled[fe_track] <= chk_enable_now;
      if (chk_send) chk_sent[fe_track] <= {chk_vga, fe_ofs_code};
    end
  end
  // Outputs are checked from the second clock edge in reset on, because the
  // flops are unknown at power-up until the first one. The start flag is set
  // procedurally, so it holds even when the flops start from random values.
  bit chk_started;

  initial begin
    chk_started = 1'b0;
    @(posedge clk);
    chk_started = 1'b1;
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) chk_started && !rst_n && $past(
      !rst_n
  ) |-> !afe_valid && afe_vga == '0 && afe_offset == '0 && !agc_valid)
  else $error("gain outputs active in reset");

  // AFE bus
  a_update_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> afe_valid == $past(
      chk_send
  ))
  else $error("AFE update rule broken for slot %0d", $past(fe_track));
  a_update_in_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   afe_valid |-> afe_track == agc_track && 32'(afe_track) < TPL)
  else $error("AFE update outside its track's slot");
  a_update_codes :
  assert property (@(posedge clk) disable iff (!rst_n) afe_valid |-> afe_offset == $past(
      fe_ofs_code
  ) && afe_vga == $past(
      chk_vga
  ))
  else $error("AFE update carries the wrong codes");

  // gain word
  a_word_passes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> agc_valid == $past(
      fe_valid
  ) && agc_track == $past(
      fe_track
  ) && agc_flags == $past(
      fe_flags
  ))
  else $error("gain word does not follow the front-end word");
  a_fine_gain :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && agc_valid |-> agc_sample == $past(
      chk_sample
  ))
  else $error("fine gain result wrong on slot %0d", agc_track);

endmodule
