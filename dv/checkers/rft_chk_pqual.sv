// Invariants of the preamble qualifier, bound into rft_pqual
module rft_chk_pqual #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic clk,
    input logic rst_n,

    // interpolants seen by the qualifier
    input logic       itr_valid,
    input logic [1:0] itr_track,
    input logic [3:0] itr_flags,

    // qualifier outputs
    input logic [TRACKS_PER_LANE-1:0] pqual_search,
    input logic [TRACKS_PER_LANE-1:0] pqual_acq,
    input logic [TRACKS_PER_LANE-1:0] pqual_lock,
    input logic [TRACKS_PER_LANE-1:0] pqual_gain_load,
    input logic                       pqual_gerr_valid,
    input logic [                1:0] pqual_gerr_track,
    input logic                       pqual_terr_valid,
    input logic [                1:0] pqual_terr_track,
    input logic [TRACKS_PER_LANE-1:0] pqual_step_valid,
    input logic [TRACKS_PER_LANE-1:0] pqual_pre_mark,
    input logic [TRACKS_PER_LANE-1:0] pqual_miss,
    input logic [TRACKS_PER_LANE-1:0] pqual_tone_miss
);

  localparam int FLAG_PRE = 3;
  localparam int STEP_TO_GAIN = 2;
  // a block takes 16 interpolants, at most one a frame
  localparam int MISS_GAP = 16 * 4;

  int chk_since_miss[TRACKS_PER_LANE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRACKS_PER_LANE; t++) chk_since_miss[t] <= MISS_GAP;
    end else begin
      for (int t = 0; t < TRACKS_PER_LANE; t++) begin
        if (pqual_miss[t]) chk_since_miss[t] <= 1;
        else if (chk_since_miss[t] < MISS_GAP) chk_since_miss[t] <= chk_since_miss[t] + 1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one state per track, entered in order
  for (genvar track = 0; track < TRACKS_PER_LANE; track++) begin : g_track
    a_one_state :
    assert property ($onehot0({pqual_search[track], pqual_acq[track], pqual_lock[track]}))
    else $error("track %0d shows more than one qualifier state", track);

    a_acq_from_search :
    assert property ($rose(pqual_acq[track]) |-> $past(pqual_search[track]))
    else $error("track %0d entered acquisition without a search", track);

    a_lock_from_acq :
    assert property ($rose(pqual_lock[track]) |-> $past(pqual_acq[track]))
    else $error("track %0d entered tracking without an acquisition", track);

    a_gain_after_step :
    assert property (pqual_gain_load[track] |-> $past(pqual_step_valid[track], STEP_TO_GAIN))
    else $error("track %0d gain load without its zero-phase step", track);

    a_step_on_detect :
    assert property (pqual_step_valid[track] |-> pqual_acq[track])
    else $error("track %0d zero-phase step outside acquisition", track);

    // tone search window
    a_miss_in_search :
    assert property (pqual_miss[track] |-> pqual_search[track] && pqual_tone_miss[track])
    else $error("track %0d tone miss outside the search or without TONE_MISS", track);

    a_tone_miss_set_by_miss :
    assert property ($rose(pqual_tone_miss[track]) |-> pqual_miss[track])
    else $error("track %0d TONE_MISS rose without a closed window", track);

    a_tone_miss_no_tone :
    assert property (pqual_tone_miss[track] |-> !pqual_acq[track] && !pqual_lock[track])
    else $error("track %0d TONE_MISS up while a tone is held", track);

    a_miss_gap :
    assert property (pqual_miss[track] |-> chk_since_miss[track] >= MISS_GAP)
    else $error("track %0d tone misses closer than one block", track);
  end

  a_one_miss :
  assert property ($onehot0(pqual_miss))
  else $error("two tone misses in one cycle");

  // one zero-phase step per cycle, error words only in acquisition
  a_one_step :
  assert property ($onehot0(pqual_step_valid))
  else $error("two zero-phase steps in one cycle");

  a_terr_in_acq :
  assert property (pqual_terr_valid |-> int'(pqual_terr_track) < TRACKS_PER_LANE &&
      pqual_acq[pqual_terr_track])
  else $error("timing error word of a track that is not in acquisition");

  a_gerr_with_terr :
  assert property (pqual_gerr_valid |-> pqual_terr_valid && pqual_gerr_track == pqual_terr_track)
  else $error("gain error word without the timing error word of the same interpolant");

  // a marked interpolant had its mark up in the cycle before
  a_mark_flag :
  assert property (itr_valid && itr_flags[FLAG_PRE] |-> int'(itr_track) < TRACKS_PER_LANE &&
      (($past(
      pqual_pre_mark
  ) >> itr_track) & 1'b1) != '0)
  else $error("FLAG_PRE on an interpolant whose track was not marked");

  // cover points
  c_detect :
  cover property (|pqual_step_valid);
  c_lock :
  cover property (|pqual_lock);
  c_mark :
  cover property (itr_valid && itr_flags[FLAG_PRE]);
  c_frozen_error :
  cover property (pqual_terr_valid && !pqual_gerr_valid);
  c_tone_miss :
  cover property (|pqual_miss);
  c_tone_after_miss :
  cover property (|(pqual_step_valid & $past(pqual_tone_miss)));

endmodule
