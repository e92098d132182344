// Framing invariants, bound to rft_frm
module rft_chk_frm #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sova_valid,
    input logic [                   1:0] sova_track,
    input logic [                   3:0] sova_flags,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_sync_cfg,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_resync_cfg,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_sector_cfg,
    input logic [   TRACKS_PER_LANE-1:0] lregs_sector_arm,
    input logic [   TRACKS_PER_LANE-1:0] pqual_miss,
    input logic                          frm_dec_valid,
    input logic [                   7:0] frm_y,
    input logic                          frm_train,
    input logic                          frm_train_bit,
    input logic                          frm_hold,
    input logic                          frm_valid,
    input logic [                   1:0] frm_track,
    input logic                          frm_bit,
    input logic [                   3:0] frm_rel,
    input logic [                   3:0] frm_flags,
    input logic [                   3:0] frm_dec_flags,
    input logic [                   5:0] frm_bitpos,
    input logic [                  11:0] frm_row,
    input logic [                   2:0] frm_seg_flags,
    input logic [                   1:0] frm_parity,
    input logic [TRACKS_PER_LANE*18-1:0] frm_pos,
    input logic [   TRACKS_PER_LANE-1:0] frm_pos_found,
    input logic [   TRACKS_PER_LANE-1:0] frm_active,
    input logic [                  15:0] frm_event,
    input logic [                   1:0] frm_event_track
);

  `include "rft_defs.vh"

  localparam int TPL = TRACKS_PER_LANE;
  localparam int LATENCY = 3;
  localparam int SEGF_SYNC = 0;
  localparam int SEGF_UNSYNC = 2;
  localparam logic [EVT_W-1:0] FRM_EVENTS = EVT_W'((1 << EVT_SYNC_FOUND) | (1 << EVT_SYNC_MISS) |
      (1 << EVT_RESYNC_FOUND) | (1 << EVT_RESYNC_MISS) | (1 << EVT_LOSS_OF_SYNC) |
      (1 << EVT_PARITY_FAIL));

  // per-track history seen at the ports
  logic [5:0] chk_last_bitpos[TPL];
  logic [11:0] chk_last_row[TPL];
  logic [TPL-1:0] chk_seen;
  logic [TPL-1:0] chk_parity;
  int chk_since_slip[TPL];
  int chk_age;
  logic [TPL-1:0] chk_found_before;

  function automatic int mark_len(logic [5:0] field);
    return (field == 0 || field > 32) ? 32 : int'(field);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seen <= '0;
      chk_parity <= '0;
      chk_age <= 0;
      chk_found_before <= '0;
      for (int t = 0; t < TPL; t++) begin
        chk_last_bitpos[t] <= '0;
        chk_last_row[t] <= '0;
        chk_since_slip[t] <= 0;
      end
    end else begin
      if (chk_age < LATENCY + 1) chk_age <= chk_age + 1;
      chk_found_before <= frm_pos_found;
      if (sova_valid && sova_track < TPL) begin
        if (sova_flags[FLAG_SLIP]) chk_since_slip[sova_track] <= 0;
        else if (chk_since_slip[sova_track] < 64)
          chk_since_slip[sova_track] <= chk_since_slip[sova_track] + 1;
      end
      if (frm_valid && frm_track < TPL) begin
        chk_seen[frm_track] <= 1'b1;
        chk_last_bitpos[frm_track] <= frm_bitpos;
        chk_last_row[frm_track] <= frm_row;
        chk_parity[frm_track] <= (frm_bitpos == 0 ? 1'b0 : chk_parity[frm_track]) ^ frm_bit;
      end
    end
  end

  logic chk_parity_now;
  logic chk_next_bit;
  logic chk_row_ok;

  assign chk_parity_now = (frm_bitpos == 0 ? 1'b0 : chk_parity[frm_track]) ^ frm_bit;
  assign chk_next_bit = frm_bitpos == 0 || (chk_seen[frm_track] &&
      frm_bitpos == chk_last_bitpos[frm_track] + 6'd1);
  assign chk_row_ok = frm_bitpos != 0 ? frm_row == chk_last_row[frm_track] :
      (!chk_seen[frm_track] || frm_row == 0 || frm_row == chk_last_row[frm_track] ||
       frm_row == chk_last_row[frm_track] + 12'd1 ||
       (frm_seg_flags[1] && frm_row > chk_last_row[frm_track]));

  // reset and empty words, the reset check from the second edge in reset
  // (a reset low from time zero reaches the flops at the first clock edge)
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !frm_valid && frm_event == '0)
  else $error("framing output active in reset");
  a_invalid_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frm_valid |-> frm_rel == '0 && frm_bitpos == '0 && frm_row == '0 && frm_seg_flags == '0)
  else $error("invalid framing word carries data");
  a_no_decision_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frm_dec_valid |-> !frm_valid && !frm_bit && frm_flags == '0 && frm_y == '0 && !frm_train &&
      !frm_hold)
  else $error("framing word without a decision carries data");
  // The decision's own flags are part of the word's flags, and a word that
  // is no codeword bit carries nothing else.
  a_dec_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_dec_flags & ~frm_flags) == '0 && (frm_valid || frm_dec_flags == frm_flags))
  else $error("decision flags %b do not match word flags %b", frm_dec_flags, frm_flags);

  // training burst: never a codeword bit, found and flywheeled are exclusive,
  // and the bits follow the shared LFSR from the burst's first decision
  logic [TRAIN_LFSR_W-1:0] chk_lfsr[TPL];
  logic [TPL-1:0] chk_in_burst;
  logic [TRAIN_LFSR_W-1:0] chk_lfsr_now;

  assign chk_lfsr_now = chk_in_burst[frm_track] ? chk_lfsr[frm_track] : TRAIN_LFSR_SEED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_burst <= '0;
      for (int t = 0; t < TPL; t++) chk_lfsr[t] <= TRAIN_LFSR_SEED;
    end else if (frm_dec_valid && frm_track < TPL) begin
      chk_in_burst[frm_track] <= frm_train || frm_hold;
      chk_lfsr[frm_track] <= {
        chk_lfsr_now[TRAIN_LFSR_W-2:0], chk_lfsr_now[TRAIN_LFSR_W-1] ^ chk_lfsr_now[TRAIN_LFSR_W-2]
      };
    end
  end

  a_train_not_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_train || frm_hold) |-> !frm_valid && !(frm_train && frm_hold))
  else $error("training flags on a codeword bit or both set");
  a_train_bit_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !(frm_train || frm_hold) |-> !frm_train_bit)
  else $error("training bit outside the burst");
  a_train_bit_lfsr :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_dec_valid && (frm_train || frm_hold) |->
      frm_train_bit == chk_lfsr_now[TRAIN_LFSR_W-1])
  else $error("track %0d training bit off the LFSR sequence", frm_track);
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age > LATENCY |-> frm_track == $past(
      sova_track, LATENCY
  ))
  else $error("framing word left in the wrong slot");
  a_track_exists :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid |-> frm_track < TPL)
  else $error("codeword bit for a slot without a track");

  // codeword order
  a_bit_order :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid |-> chk_next_bit)
  else
    $error(
        "track %0d bit position %0d does not follow %0d",
        frm_track,
        frm_bitpos,
        chk_last_bitpos[frm_track]
    );
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid |-> chk_row_ok)
  else $error("track %0d row %0d does not follow %0d", frm_track, frm_row, chk_last_row[frm_track]);

  // segment flags and parity
  a_sync_xor_unsync :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid |-> frm_seg_flags[SEGF_SYNC] != frm_seg_flags[SEGF_UNSYNC])
  else $error("SYNC and UNSYNC agree");
  a_parity_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid && frm_bitpos != 6'd63 |-> frm_parity == PAR_NONE)
  else $error("parity status before bit 63");
  a_parity_unsync :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid && frm_bitpos == 6'd63 && frm_seg_flags[SEGF_UNSYNC] |-> frm_parity == PAR_NONE)
  else $error("parity checked on an unsynchronized codeword");
  a_parity_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid && frm_bitpos == 6'd63 && frm_seg_flags[SEGF_SYNC] |->
      frm_parity == (chk_parity_now ? PAR_FAIL : PAR_OK))
  else $error("track %0d parity status wrong", frm_track);
  a_parity_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_event[EVT_PARITY_FAIL] == (frm_valid && frm_parity == PAR_FAIL))
  else $error("PARITY_FAIL event and parity status disagree");

  // A slip-flagged decision unsynchronizes its track at once, and only a
  // found mark whose every bit follows the slip synchronizes it again.
  a_slip_unsyncs :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age > LATENCY && frm_valid && $past(
      sova_flags[FLAG_SLIP], LATENCY
  ) |-> frm_seg_flags[SEGF_UNSYNC])
  else $error("track %0d codeword bit with a slip is not unsynchronized", frm_track);
  a_found_rises_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_pos_found & ~chk_found_before) != '0 |->
      (frm_event[EVT_SYNC_FOUND] || frm_event[EVT_RESYNC_FOUND]) &&
      (frm_pos_found & ~chk_found_before) == TPL'(1 << frm_event_track))
  else $error("found flag rose without a found mark");
  a_resync_after_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_event[EVT_RESYNC_FOUND] |->
      chk_since_slip[frm_event_track] >= mark_len(
      lregs_resync_cfg[frm_event_track*32+:6]
  ))
  else $error("track %0d resync mark overlaps a slip", frm_event_track);
  a_sync_after_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_event[EVT_SYNC_FOUND] |->
      chk_since_slip[frm_event_track] >= mark_len(
      lregs_sync_cfg[frm_event_track*32+:6]
  ))
  else $error("track %0d sync mark overlaps a slip", frm_event_track);

  // events
  a_event_codes :
  assert property (@(posedge clk) disable iff (!rst_n) (frm_event & ~FRM_EVENTS) == '0)
  else $error("framing raised a foreign event code");
  a_event_found_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frm_event[EVT_SYNC_FOUND] && frm_event[EVT_SYNC_MISS]) &&
      !(frm_event[EVT_RESYNC_FOUND] && frm_event[EVT_RESYNC_MISS]))
  else $error("mark both found and missed");
  a_loss_with_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_event[EVT_LOSS_OF_SYNC] |-> frm_event[EVT_RESYNC_MISS])
  else $error("loss of sync without a missed mark");

  // A tone search miss of the qualifier leaves as SYNC_MISS of its track
  // within three frames (a word with its own sync event holds it for one),
  // unless the track is disabled first.
  localparam int TONE_MISS_LIMIT = 3 * FRAME_LEN;
  logic [TPL-1:0] chk_tone_pend;
  int chk_tone_age[TPL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tone_pend <= '0;
      for (int t = 0; t < TPL; t++) chk_tone_age[t] <= 0;
    end else begin
      for (int t = 0; t < TPL; t++) begin
        if (pqual_miss[t]) begin
          chk_tone_pend[t] <= 1'b1;
          chk_tone_age[t]  <= 0;
        end else if ((frm_event[EVT_SYNC_MISS] && frm_event_track == 2'(t)) ||
                     !lregs_trk_ctrl[t*32]) begin
          chk_tone_pend[t] <= 1'b0;
        end else if (chk_tone_pend[t]) begin
          chk_tone_age[t] <= chk_tone_age[t] + 1;
        end
      end
    end
  end

  for (genvar t = 0; t < TPL; t++) begin : g_tone_miss
    a_tone_miss_raised :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_tone_pend[t] |-> chk_tone_age[t] < TONE_MISS_LIMIT)
    else $error("track %0d tone search miss not raised as SYNC_MISS", t);
  end

  // TAIL: after bit 63 of the last row the track stays active for its next
  // slot and leaves the sector in the one after. An arm or a disable seen in
  // between ends the check, because either moves the track on by itself.
  logic [TPL-1:0] chk_tail;
  logic [TPL-1:0] chk_tail_second;
  logic chk_last_bit;

  assign chk_last_bit = frm_valid && frm_track < TPL && frm_bitpos == 6'd63 &&
      frm_row + 12'd1 == lregs_sector_cfg[int'(frm_track)*32+:ROW_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tail <= '0;
      chk_tail_second <= '0;
    end else begin
      for (int t = 0; t < TPL; t++) begin
        if (lregs_sector_arm[t] || !lregs_trk_ctrl[t*32]) begin
          chk_tail[t] <= 1'b0;
        end else if (chk_last_bit && frm_track == 2'(t)) begin
          chk_tail[t] <= 1'b1;
          chk_tail_second[t] <= 1'b0;
        end else if (chk_tail[t] && frm_track == 2'(t)) begin
          chk_tail[t] <= !chk_tail_second[t];
          chk_tail_second[t] <= 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < TPL; t++) begin : g_tail
    a_tail_two_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_tail[t] && frm_track == 2'(t) && !lregs_sector_arm[t] && lregs_trk_ctrl[t*32] |->
        frm_active[t] == !chk_tail_second[t])
    else
      $error(
          "track %0d %s the sector in slot %0d of TAIL",
          t,
          chk_tail_second[t] ? "did not leave" : "left",
          chk_tail_second[t] ? 2 : 1
      );
  end

  c_sync_found :
  cover property (@(posedge clk) disable iff (!rst_n) frm_event[EVT_SYNC_FOUND]);
  c_sync_miss :
  cover property (@(posedge clk) disable iff (!rst_n) frm_event[EVT_SYNC_MISS]);
  c_tone_miss :
  cover property (@(posedge clk) disable iff (!rst_n) |pqual_miss);
  c_resync_realign :
  cover property (@(posedge clk) disable iff (!rst_n) frm_valid && frm_seg_flags[1]);
  c_loss_of_sync :
  cover property (@(posedge clk) disable iff (!rst_n) frm_event[EVT_LOSS_OF_SYNC]);
  c_train_found :
  cover property (@(posedge clk) disable iff (!rst_n) frm_train);
  c_train_hold :
  cover property (@(posedge clk) disable iff (!rst_n) frm_hold);
  c_slip_in_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) frm_valid && frm_flags[FLAG_SLIP]);

  // One resync event per mark. Marks lie at least a codeword apart, so two
  // RESYNC_FOUND or RESYNC_MISS events of one sector never share a row.
  logic [TPL-1:0] chk_mark_any;
  logic [11:0] chk_mark_row[TPL];
  logic chk_resync_event;
  logic [11:0] chk_event_row;

  assign chk_resync_event = frm_event_track < TPL &&
      (frm_event[EVT_RESYNC_FOUND] || frm_event[EVT_RESYNC_MISS]);
  assign chk_event_row = frm_pos[int'(frm_event_track)*POS_W+CW_BIT_W+:ROW_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mark_any <= '0;
      for (int t = 0; t < TPL; t++) chk_mark_row[t] <= '0;
    end else begin
      chk_mark_any <= chk_mark_any & frm_active;
      if (chk_resync_event) begin
        chk_mark_any[frm_event_track] <= 1'b1;
        chk_mark_row[frm_event_track] <= chk_event_row;
      end
    end
  end

  a_one_event_per_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_resync_event && chk_mark_any[frm_event_track] |->
      chk_event_row != chk_mark_row[frm_event_track])
  else
    $error(
        "track %0d raised a second resync event in row %0d",
        $sampled(
            frm_event_track
        ),
        $sampled(
            chk_event_row
        )
    );

endmodule

bind rft_frm rft_chk_frm #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_frm (
    .clk(clk),
    .rst_n(rst_n),
    .sova_valid(sova_valid),
    .sova_track(sova_track),
    .sova_flags(sova_flags),
    .lregs_sync_cfg(lregs_sync_cfg),
    .lregs_resync_cfg(lregs_resync_cfg),
    .lregs_trk_ctrl(lregs_trk_ctrl),
    .lregs_sector_cfg(lregs_sector_cfg),
    .lregs_sector_arm(lregs_sector_arm),
    .pqual_miss(pqual_miss),
    .frm_dec_valid(frm_dec_valid),
    .frm_y(frm_y),
    .frm_train(frm_train),
    .frm_train_bit(frm_train_bit),
    .frm_hold(frm_hold),
    .frm_valid(frm_valid),
    .frm_track(frm_track),
    .frm_bit(frm_bit),
    .frm_rel(frm_rel),
    .frm_flags(frm_flags),
    .frm_dec_flags(frm_dec_flags),
    .frm_bitpos(frm_bitpos),
    .frm_row(frm_row),
    .frm_seg_flags(frm_seg_flags),
    .frm_parity(frm_parity),
    .frm_pos(frm_pos),
    .frm_pos_found(frm_pos_found),
    .frm_active(frm_active),
    .frm_event(frm_event),
    .frm_event_track(frm_event_track)
);
