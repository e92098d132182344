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
    input logic [TRACKS_PER_LANE*32-1:0] lregs_agc_loop,
    input logic                          tdet_valid,
    input logic [                   1:0] tdet_track,
    input logic [                   9:0] tdet_s,
    input logic [                   3:0] tdet_flags,
    input logic [   TRACKS_PER_LANE-1:0] pqual_search,
    input logic [   TRACKS_PER_LANE-1:0] pqual_gain_load,
    input logic                          pqual_gerr_valid,
    input logic [                   1:0] pqual_gerr_track,
    input logic [TRACKS_PER_LANE*32-1:0] agc_gain_state,
    input logic                          agc_valid,
    input logic [                   1:0] agc_track,
    input logic [                   9:0] agc_sample,
    input logic [                   3:0] agc_flags,
    input logic                          afe_valid,
    input logic [                   1:0] afe_track,
    input logic [                   7:0] afe_vga,
    input logic [                   7:0] afe_offset,
    input logic [                   3:0] agc_sel_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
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
  logic chk_loop_on;
  logic [9:0] chk_gain;
  logic [9:0] chk_gain_ahead;
  int chk_next;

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
    chk_loop_on = 1'b0;
    chk_gain_ahead = '0;
    // The fine gain of a word is chosen in the cycle before it.
    chk_next = (int'(fe_track) + 1) % FRAME_LEN;
    if (chk_next < TPL) begin
      chk_gain_ahead = (lregs_trk_ctrl[32*chk_next] && lregs_agc_loop[32*chk_next+F_AGC_LOOP_EN]) ?
          agc_gain_state[32*chk_next+:10] : lregs_agc_cfg[32*chk_next+:10];
    end
    if (32'(fe_track) < TPL) begin
      // With the loop on, the codes in use are the state shown for the track.
      chk_enable_now = lregs_trk_ctrl[32*fe_track];
      chk_loop_on = chk_enable_now && lregs_agc_loop[32*fe_track+F_AGC_LOOP_EN];
      chk_vga = chk_loop_on ? agc_gain_state[32*fe_track+16+:VGA_W] :
          lregs_agc_cfg[32*fe_track+16+:VGA_W];
      chk_send = chk_fresh[fe_track] || (chk_enable_now && !chk_enabled[fe_track]) ||
          chk_sent[fe_track] != {chk_vga, fe_ofs_code};
      chk_sample = fine_gain(fe_sample, chk_gain);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) chk_gain <= '0;
    else chk_gain <= chk_gain_ahead;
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

  // the one-hot slot ring follows the front end's slot
  a_sel_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> agc_sel_s1 == 4'(1 << fe_track))
  else $error("slot ring %b while fe_track is %0d", agc_sel_s1, fe_track);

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

  // Loop state rules. Per track, the checker notes whether an error that the
  // loop may use or a gain load arrived since the track's last slot. The
  // state of a slot shows two cycles after it, so the notes of the slot are
  // delayed to match.
  logic [TPL-1:0] chk_usable;
  logic [TPL-1:0] chk_loaded;
  logic [TPL-1:0] chk_slot_note;
  logic [TPL-1:0] chk_loop_note;
  logic [TPL-1:0] chk_hold_note;
  logic [TPL-1:0] chk_search_note;
  logic [TPL-1:0] chk_usable_note;
  logic [TPL-1:0] chk_loaded_note;
  logic [3:0] chk_step_note[TPL];
  logic [31:0] chk_state_note;
  logic [TPL-1:0] chk_slot_before;
  logic [TPL-1:0] chk_loop_before;
  logic [TPL-1:0] chk_hold_before;
  logic [TPL-1:0] chk_search_before;
  logic [TPL-1:0] chk_usable_before;
  logic [TPL-1:0] chk_loaded_before;
  logic [3:0] chk_step_before[TPL];
  logic [31:0] chk_state_before;

  always_ff @(posedge clk) begin
    chk_state_note   <= 32'(fe_track) < TPL ? agc_gain_state[32*fe_track+:32] : '0;
    chk_state_before <= chk_state_note;
    for (int k = 0; k < TPL; k++) begin
      logic here;
      logic tdet_in;
      logic gerr_in;
      here = 32'(fe_track) == k;
      tdet_in = tdet_valid && 32'(tdet_track) == k && !tdet_flags[FLAG_FREEZE] && tdet_s != '0;
      gerr_in = pqual_gerr_valid && 32'(pqual_gerr_track) == k;
      chk_slot_note[k] <= here;
      chk_loop_note[k] <= lregs_trk_ctrl[32*k] && lregs_agc_loop[32*k+F_AGC_LOOP_EN];
      chk_hold_note[k] <= lregs_trk_ctrl[32*k+F_CTRL_ADAPT_HOLD];
      chk_search_note[k] <= pqual_search[k] && lregs_agc_loop[32*k+F_AGC_SEARCH_EN];
      chk_step_note[k] <= lregs_agc_loop[32*k+F_AGC_SEARCH_STEP_LSB+:4];
      chk_usable_note[k] <= chk_usable[k];
      chk_loaded_note[k] <= chk_loaded[k];
      chk_slot_before[k] <= chk_slot_note[k];
      chk_loop_before[k] <= chk_loop_note[k];
      chk_hold_before[k] <= chk_hold_note[k];
      chk_search_before[k] <= chk_search_note[k];
      chk_step_before[k] <= chk_step_note[k];
      chk_usable_before[k] <= chk_usable_note[k];
      chk_loaded_before[k] <= chk_loaded_note[k];
      if (!rst_n) begin
        chk_usable[k] <= 1'b0;
        chk_loaded[k] <= 1'b0;
      end else begin
        chk_usable[k] <= tdet_in || gerr_in || (chk_usable[k] && !here);
        chk_loaded[k] <= pqual_gain_load[k] || (chk_loaded[k] && !here);
      end
    end
  end

  for (genvar k = 0; k < TPL; k++) begin : g_loop
    wire [10:0] gain_now = {1'b0, agc_gain_state[32*k+:10]};
    wire [10:0] gain_before = {1'b0, chk_state_before[9:0]};
    wire [10:0] gain_double = {gain_before[9:0], 1'b0};
    wire [7:0] vga_now = agc_gain_state[32*k+16+:8];
    wire [7:0] vga_before = chk_state_before[23:16];
    wire [8:0] vga_up = 9'(vga_before) + 9'(chk_step_before[k]);
    wire [8:0] vga_down = 9'(vga_before) - 9'(chk_step_before[k]);
    wire vga_search_ok = vga_now == (vga_up[8] ? 8'd255 : vga_up[7:0]) ||
        vga_now == (vga_down[8] ? 8'd0 : vga_down[7:0]);
    wire gain_fixed_ok = gain_now == gain_before || gain_now == gain_before >> 1 ||
        gain_now == gain_double || gain_now == gain_double + 11'd1 ||
        (gain_before >= 11'd512 && gain_now == 11'd1023);

    a_state_in_own_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n, 2
    ) && !chk_slot_before[k] |-> $stable(
        agc_gain_state[32*k+:32]
    ))
    else $error("gain state of track %0d changed outside its slot", k);

    // The shown gain has 8 fractional bits, so a halving or doubling of G
    // shows as a halving or doubling within one LSB.
    a_frozen_gain_holds :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && chk_slot_before[k] && chk_loop_before[k] && $past(
        chk_loop_before[k], FRAME_LEN
    ) && !chk_loaded_before[k] && (!chk_usable_before[k] || chk_hold_before[k]) |-> gain_fixed_ok)
    else $error("gain of track %0d moved without a usable error", k);

    a_vga_rule :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && chk_slot_before[k] && chk_loop_before[k] && $past(
        chk_loop_before[k], FRAME_LEN
    ) && vga_now != vga_before |->
        (chk_search_before[k] ? vga_search_ok :
         !chk_hold_before[k] && (vga_now == vga_before + 8'd16 || vga_now == vga_before - 8'd16)))
    else $error("VGA code of track %0d moved outside the step and search rules", k);
  end

endmodule
