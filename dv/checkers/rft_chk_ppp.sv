// Post-processor invariants, bound to rft_ppp
module rft_chk_ppp #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       frm_dec_valid,
    input logic                       frm_valid,
    input logic                       frm_bit,
    input logic [                1:0] frm_track,
    input logic [                3:0] frm_dec_flags,
    input logic [                5:0] frm_bitpos,
    input logic [               11:0] frm_row,
    input logic [                1:0] frm_parity,
    input logic [               31:0] ppp_cfg,
    input logic                       ppp_valid,
    input logic [                1:0] ppp_track,
    input logic                       ppp_bit,
    input logic [                3:0] ppp_rel,
    input logic [                3:0] ppp_flags,
    input logic [                5:0] ppp_bitpos,
    input logic [               11:0] ppp_row,
    input logic [                2:0] ppp_seg_flags,
    input logic [                1:0] ppp_parity,
    input logic [TRACKS_PER_LANE-1:0] ppp_active,
    input logic [               15:0] ppp_event,
    input logic [                1:0] ppp_event_track
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam int TPL = TRACKS_PER_LANE;
  localparam int ROW_COUNT = 4096;
  localparam logic [EVT_W-1:0] PPP_EVENTS = EVT_W'((1 << EVT_PARITY_FAIL) | (1 << EVT_CORRECTED));

  int chk_age;

  // codeword bits in and out of the delay, per track
  int chk_in[TPL];
  int chk_out[TPL];
  logic [TPL-1:0] chk_parity;
  logic chk_parity_now;
  logic [TPL-1:0] chk_flagged;
  logic chk_flagged_in;
  logic [ROW_COUNT-1:0] chk_row_flagged[TPL];
  logic chk_flagged_now;

  assign chk_parity_now = (ppp_bitpos == 0 ? 1'b0 : chk_parity[ppp_track]) ^ ppp_bit;
  // A codeword is flagged by the decisions' own flags on the way in, not by
  // ppp_flags, which also carry the flags of the mark before the codeword.
  // The row at bit 63 keys the codeword across the delay.
  assign chk_flagged_in = (frm_bitpos == 0 ? 1'b0 : chk_flagged[frm_track]) ||
      frm_dec_flags[FLAG_ERASE] || frm_dec_flags[FLAG_FREEZE];
  assign chk_flagged_now = chk_row_flagged[ppp_track][ppp_row];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= 0;
      chk_parity <= '0;
      chk_flagged <= '0;
      for (int t = 0; t < TPL; t++) begin
        chk_in[t] <= 0;
        chk_out[t] <= 0;
        chk_row_flagged[t] <= '0;
      end
    end else begin
      if (chk_age < PPP_LATENCY + 1) chk_age <= chk_age + 1;
      if (frm_valid && frm_track < TPL) begin
        chk_in[frm_track] <= chk_in[frm_track] + 1;
        chk_flagged[frm_track] <= chk_flagged_in;
        if (frm_bitpos == 6'd63) chk_row_flagged[frm_track][frm_row] <= chk_flagged_in;
      end
      if (ppp_valid && ppp_track < TPL) begin
        chk_out[ppp_track] <= chk_out[ppp_track] + 1;
        chk_parity[ppp_track] <= chk_parity_now;
      end
    end
  end

  // slot order: the lane shares one event port with framing on this rule
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_age > PPP_LATENCY && ppp_cfg[F_PPP_ENABLE] && $past(
      ppp_cfg[F_PPP_ENABLE]
  ) |-> ppp_track == $past(
      frm_track, PPP_LATENCY
  ) && ppp_event_track == ppp_track)
  else $error("post-processor word left in the wrong slot");
  a_slot_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_age > 1 && !ppp_cfg[F_PPP_ENABLE] && !$past(
      ppp_cfg[F_PPP_ENABLE]
  ) |-> ppp_track == $past(
      frm_track
  ))
  else $error("pass-through word left in the wrong slot");
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ppp_valid && ppp_event == '0)
  else $error("post-processor output active in reset");
  a_invalid_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ppp_valid |-> !ppp_bit && ppp_rel == '0 && ppp_flags == '0 && ppp_bitpos == '0 &&
      ppp_row == '0 && ppp_seg_flags == '0 && ppp_parity == '0 && ppp_event == '0)
  else $error("invalid post-processor word carries data");

  // nothing duplicated: a track never sends more codeword bits than it got
  a_no_extra_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_track < TPL |-> chk_out[ppp_track] < chk_in[ppp_track])
  else $error("track %0d sent more codeword bits than framing gave", ppp_track);

  // parity status and events of bit 63
  a_parity_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_bitpos != 6'd63 |-> ppp_parity == PAR_NONE && ppp_event == '0)
  else $error("parity status or event before bit 63");
  a_event_codes :
  assert property (@(posedge clk) disable iff (!rst_n) (ppp_event & ~PPP_EVENTS) == '0)
  else $error("post-processor raised a foreign event code");
  a_corrected_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_event[EVT_CORRECTED] == (ppp_valid && ppp_parity == PAR_CORRECTED))
  else $error("CORRECTED event and parity status disagree");
  a_corrected_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_event[EVT_CORRECTED] |-> ppp_event[EVT_PARITY_FAIL])
  else $error("codeword corrected without a parity failure");
  a_fail_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_parity == PAR_FAIL |-> ppp_event[EVT_PARITY_FAIL] == ppp_cfg[F_PPP_ENABLE])
  else $error("failed codeword without PARITY_FAIL");
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_age > 1 && !ppp_cfg[F_PPP_ENABLE] && !$past(
      ppp_cfg[F_PPP_ENABLE]
  ) |-> ppp_valid == $past(
      frm_valid
  ) && ppp_parity == $past(
      frm_valid ? frm_parity : 2'd0
  ) && ppp_bit == $past(
      frm_valid && frm_bit
  ) && ppp_event == '0)
  else $error("disabled post-processor changed the word");

  // An odd event flips an odd number of bits, so a corrected codeword leaves
  // with even parity.
  a_corrected_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_bitpos == 6'd63 && ppp_parity == PAR_CORRECTED |-> !chk_parity_now)
  else $error("track %0d corrected codeword fails parity", ppp_track);
  // a codeword with ERASE or FREEZE on one of its own decisions
  a_flagged_uncorrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_bitpos == 6'd63 && ppp_track < TPL && chk_flagged_now |->
      ppp_parity != PAR_CORRECTED)
  else $error("track %0d corrected a codeword with ERASE or FREEZE", ppp_track);
  a_held_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_cfg[F_PPP_ENABLE] && ppp_track < TPL |-> ppp_active[ppp_track])
  else $error("track %0d sends held bits while not active", ppp_track);

  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ppp_event[EVT_CORRECTED]);
  c_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      ppp_event[EVT_PARITY_FAIL] && !ppp_event[EVT_CORRECTED]);
  c_flagged_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      ppp_valid && ppp_bitpos == 6'd63 && chk_flagged_now && ppp_parity == PAR_FAIL);
  c_input_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      frm_dec_valid && frm_valid && frm_bitpos == 6'd63 && frm_parity == PAR_FAIL);

endmodule

bind rft_ppp rft_chk_ppp #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_ppp (
    .clk(clk),
    .rst_n(rst_n),
    .frm_dec_valid(frm_dec_valid),
    .frm_valid(frm_valid),
    .frm_bit(frm_bit),
    .frm_track(frm_track),
    .frm_dec_flags(frm_dec_flags),
    .frm_bitpos(frm_bitpos),
    .frm_row(frm_row),
    .frm_parity(frm_parity),
    .ppp_cfg(ppp_cfg),
    .ppp_valid(ppp_valid),
    .ppp_track(ppp_track),
    .ppp_bit(ppp_bit),
    .ppp_rel(ppp_rel),
    .ppp_flags(ppp_flags),
    .ppp_bitpos(ppp_bitpos),
    .ppp_row(ppp_row),
    .ppp_seg_flags(ppp_seg_flags),
    .ppp_parity(ppp_parity),
    .ppp_active(ppp_active),
    .ppp_event(ppp_event),
    .ppp_event_track(ppp_event_track)
);
