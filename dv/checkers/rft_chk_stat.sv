// Store writes, solver turns and job bounds, context resets, the target step,
// the target bypass and the training start of the statistics engine
module rft_chk_stat #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int NUM_CTX = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                        1:0] eq_track,
    input logic                               frm_valid,
    input logic [                        1:0] frm_track,
    input logic                               frm_train,
    input logic                               frm_hold,
    input logic [        TRACKS_PER_LANE-1:0] stat_enable,
    input logic                               stat_write_p5,
    input logic [                        1:0] stat_track_p5,
    input logic [     TRACKS_PER_LANE*24-1:0] stat_acc1,
    input logic [     TRACKS_PER_LANE*24-1:0] stat_acc2,
    input logic                               stat_ps_we,
    input logic [                        1:0] stat_ps_track,
    input logic                               stat_singular,
    input logic [        TRACKS_PER_LANE-1:0] lregs_ctx_reset,
    input logic [        TRACKS_PER_LANE-1:0] stat_tgt_en,
    input logic [                        3:0] stat_mu_p2,
    input logic [      TRACKS_PER_LANE*4-1:0] stat_mu,
    input logic [      TRACKS_PER_LANE*4-1:0] stat_k,
    input logic [        TRACKS_PER_LANE-1:0] stat_ctx_en,
    input logic [     TRACKS_PER_LANE*32-1:0] stat_target,
    input logic [     TRACKS_PER_LANE*32-1:0] lregs_det_target,
    input logic [TRACKS_PER_LANE*NUM_CTX-1:0] stat_used,
    input logic [        TRACKS_PER_LANE-1:0] stat_pend_valid,
    input logic [      TRACKS_PER_LANE*5-1:0] stat_refresh,
    input logic                               turn_start,
    input logic [                        1:0] turn_track,
    input logic                               job_start,
    input logic                               job_has_refresh,
    input logic                               job_active
);

  localparam int ROUND = 112;
  localparam int SOLVE_WRITE = 24;
  localparam int REFRESH_BOUND = 920;
  localparam int MU_STABLE = 12;
  localparam int MU_OVER_K = 4;
  localparam int FILL_FULL = 4;
  localparam int WRITE_DELAY = 5;
  localparam int LMS_DELAY = 3;

  // The target step is 2^-12 or smaller, and 2^-(K+4) or smaller for the
  // track's forgetting exponent K, so that the context means follow the
  // committed target
  a_target_step :
  assert property (@(posedge clk) disable iff (!rst_n) stat_mu_p2 >= MU_STABLE);

  for (genvar trk = 0; trk < TRACKS_PER_LANE; trk++) begin : g_step
    a_target_step_k :
    assert property (@(posedge clk) disable iff (!rst_n)
      stat_mu[trk*4+:4] >= MU_STABLE && stat_mu[trk*4+:4] >= stat_k[trk*4+:4] + MU_OVER_K);
  end

  // a solve or refresh writes in its own track's slot
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stat_ps_we |-> stat_ps_track == eq_track);

  // The checker's own view of the running job of either kind, counted from
  // its start. A store write must come from it, in its track, in phases 1 to
  // 24, and never once a context reset of its track has dropped it.
  int unsigned chk_job_age;
  logic [1:0] chk_job_track;
  logic chk_job_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_job_age <= 0;
      chk_job_track <= '0;
      chk_job_dropped <= 1'b0;
    end else if (job_start) begin
      chk_job_age <= 1;
      chk_job_track <= turn_track;
      chk_job_dropped <= 1'b0;
    end else if (chk_job_age != 0) begin
      chk_job_age <= chk_job_age == SOLVE_WRITE ? 0 : chk_job_age + 1;
      if (lregs_ctx_reset[chk_job_track]) chk_job_dropped <= 1'b1;
    end
  end

  a_write_from_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_ps_we |-> chk_job_age != 0 && job_active && stat_ps_track == chk_job_track &&
      !chk_job_dropped && !lregs_ctx_reset[chk_job_track]);

  // turns fall in their own slot, and a job never starts over another
  a_turn_slot :
  assert property (@(posedge clk) disable iff (!rst_n) turn_start |-> eq_track == turn_track);
  a_job_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> turn_start && !job_active);

  // Age of the running solve and whether a context reset of its track has
  // dropped it. The solve must write or raise EVT_SINGULAR in phase 24
  // exactly when it was not dropped.
  int unsigned chk_age;
  logic chk_solving;
  logic chk_dropped;
  logic [1:0] chk_track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= 0;
      chk_solving <= 1'b0;
      chk_dropped <= 1'b0;
      chk_track <= '0;
    end else if (job_start && !job_has_refresh) begin
      chk_age <= 1;
      chk_solving <= 1'b1;
      chk_dropped <= 1'b0;
      chk_track <= turn_track;
    end else if (chk_solving) begin
      chk_age <= chk_age + 1;
      if (lregs_ctx_reset[chk_track]) chk_dropped <= 1'b1;
      if (chk_age == SOLVE_WRITE) chk_solving <= 1'b0;
    end
  end

  wire chk_due = chk_solving && chk_age == SOLVE_WRITE;
  wire chk_ended = stat_ps_we || stat_singular;
  wire chk_dropped_now = chk_dropped || lregs_ctx_reset[chk_track];

  a_solve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_due |-> chk_ended == !chk_dropped_now);
  a_solve_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_singular |-> chk_due && stat_ps_track == chk_track);

  // The turn checks hold only while the slots advance by one every cycle, as
  // they do in the lane from the first cycle after reset.
  logic [1:0] chk_prev_slot;
  logic chk_slots_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_slot <= '0;
      chk_slots_run <= 1'b0;
    end else begin
      chk_prev_slot <= eq_track;
      chk_slots_run <= eq_track == chk_prev_slot + 2'd1;
    end
  end

  wire chk_slot_step = chk_slots_run && eq_track == chk_prev_slot + 2'd1;

  for (genvar trk = 0; trk < TRACKS_PER_LANE; trk++) begin : g_track
    // a context reset empties every context of its track at the next edge
    a_reset_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        lregs_ctx_reset[trk] |=> stat_used[trk*NUM_CTX+:NUM_CTX] == '0);

    // with target adaptation off the detector sees DET_TARGET unchanged
    a_target_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        !stat_tgt_en[trk] |-> stat_target[trk*32+:32] == lregs_det_target[trk*32+:32]);

    // Each track's turn comes every 112 cycles, whatever the other tracks do.
    int unsigned chk_since;
    logic chk_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_since <= 0;
        chk_seen  <= 1'b0;
      end else if (!chk_slot_step) begin
        chk_since <= 0;
        chk_seen  <= 1'b0;
      end else if (turn_start && turn_track == trk) begin
        chk_since <= 1;
        chk_seen  <= 1'b1;
      end else begin
        chk_since <= chk_since + 1;
      end
    end

    a_turn_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_slot_step && turn_start && turn_track == trk && chk_seen |-> chk_since == ROUND);
    a_turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) chk_seen |-> chk_since <= ROUND);

    // a pending context is taken at the track's next turn unless a refresh runs
    a_pending_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        turn_start && turn_track == trk && stat_ctx_en[trk] && !lregs_ctx_reset[trk] &&
        stat_pend_valid[trk] && stat_refresh[trk*5+:5] == '0 |-> job_start && !job_has_refresh);

    // a target refresh of 16 contexts ends within its bound
    int unsigned chk_refresh_age;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) chk_refresh_age <= 0;
      else if (stat_refresh[trk*5+:5] == 5'd16 || stat_refresh[trk*5+:5] == '0)
        chk_refresh_age <= 0;
      else chk_refresh_age <= chk_refresh_age + 1;
    end

    a_refresh_bound :
    assert property (@(posedge clk) disable iff (!rst_n) chk_refresh_age < REFRESH_BOUND);

    // The checker's own fill count of the track, from zero at ENABLE low or a
    // context reset. Only a training word that is not flywheeled takes it
    // off zero, and a word adapts only when it found the count at four.
    int unsigned chk_fill;
    logic [WRITE_DELAY:1] chk_full_past;
    logic chk_tgt_en_past;
    logic [47:0] chk_acc_past;
    wire chk_word = frm_valid && frm_track == trk && stat_enable[trk];
    wire [47:0] chk_acc = {stat_acc2[trk*24+:24], stat_acc1[trk*24+:24]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) chk_fill <= 0;
      else if (!stat_enable[trk] || lregs_ctx_reset[trk]) chk_fill <= 0;
      else if (chk_word && chk_fill < FILL_FULL && (chk_fill != 0 || (frm_train && !frm_hold)))
        chk_fill <= chk_fill + 1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_full_past <= '0;
        chk_tgt_en_past <= 1'b0;
        chk_acc_past <= '0;
      end else begin
        chk_full_past <= {chk_full_past[WRITE_DELAY-1:1], chk_fill == FILL_FULL};
        chk_tgt_en_past <= stat_tgt_en[trk];
        chk_acc_past <= chk_acc;
      end
    end

    // a word in t writes its context in t+5, and its target step shows in t+3
    a_ctx_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        stat_write_p5 && stat_track_p5 == trk |-> chk_full_past[WRITE_DELAY]);
    a_target_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_tgt_en_past && chk_acc != chk_acc_past |-> chk_full_past[LMS_DELAY]);

    c_word_unarmed :
    cover property (@(posedge clk) disable iff (!rst_n)
        chk_word && chk_fill == 0 && !frm_train ##1 chk_fill == 0);
  end

  c_refresh_write :
  cover property (@(posedge clk) disable iff (!rst_n) job_active && stat_ps_we && job_has_refresh);

endmodule
