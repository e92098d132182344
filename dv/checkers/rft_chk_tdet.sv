// Tentative detector rules, bound to rft_tdet
module rft_chk_tdet #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          eq_valid,
    input logic [                   1:0] eq_track,
    input logic [                   7:0] eq_y,
    input logic [                   3:0] eq_flags,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic [TRACKS_PER_LANE*32-1:0] stat_target,
    input logic                          tdet_valid,
    input logic [                   1:0] tdet_track,
    input logic                          tdet_bit,
    input logic [                   7:0] tdet_y,
    input logic [                   9:0] tdet_s,
    input logic [                   3:0] tdet_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TPL = TRACKS_PER_LANE;
  localparam int WINDOW = TDET_DELAY + 3;

  // Reference of everything but the decision itself: per track the last
  // WINDOW valid words since ENABLE rose, newest first.
  logic [Y_W-1:0] chk_y[TPL][WINDOW];
  logic [FLAG_W-1:0] chk_flags[TPL][WINDOW];
  int chk_steps[TPL];
  int chk_sent[TPL];
  logic [1:0] chk_hist[TPL];

  logic chk_expect_valid;
  logic [Y_W-1:0] chk_expect_y;
  logic [FLAG_W-1:0] chk_expect_flags;
  logic chk_enabled;

  always_comb begin
    chk_expect_valid = 1'b0;
    chk_expect_y = '0;
    chk_expect_flags = '0;
    chk_enabled = 1'b0;
    if (32'(eq_track) < TPL) begin
      chk_enabled = lregs_trk_ctrl[32*eq_track];
      chk_expect_valid = eq_valid && chk_enabled && chk_steps[eq_track] >= WINDOW - 1;
      if (chk_expect_valid) begin
        chk_expect_y = chk_y[eq_track][TDET_DELAY-1];
        chk_expect_flags = chk_flags[eq_track][TDET_DELAY-1];
        chk_expect_flags[FLAG_FREEZE] = eq_flags[FLAG_FREEZE];
        for (int i = 0; i < WINDOW - 1; i++) begin
          if (chk_flags[eq_track][i][FLAG_FREEZE]) chk_expect_flags[FLAG_FREEZE] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        chk_steps[t] <= 0;
        for (int i = 0; i < WINDOW; i++) begin
          chk_y[t][i] <= '0;
          chk_flags[t][i] <= '0;
        end
      end
    end else if (32'(eq_track) < TPL) begin
      if (!chk_enabled) begin
        chk_steps[eq_track] <= 0;
      end else if (eq_valid) begin
        if (chk_steps[eq_track] < WINDOW) chk_steps[eq_track] <= chk_steps[eq_track] + 1;
        chk_y[eq_track][0] <= eq_y;
        chk_flags[eq_track][0] <= eq_flags;
        for (int i = 1; i < WINDOW; i++) begin
          chk_y[eq_track][i] <= chk_y[eq_track][i-1];
          chk_flags[eq_track][i] <= chk_flags[eq_track][i-1];
        end
      end
    end
  end

  // Decisions sent since ENABLE rose, for the ideal value
  function automatic logic signed [TDET_S_W-1:0] tap(input logic a, input logic [7:0] value);
    return a ? TDET_S_W'($signed(value)) : -TDET_S_W'($signed(value));
  endfunction

  logic [TDET_S_W-1:0] chk_expect_s;
  logic chk_s_known;
  logic [31:0] chk_target;
  logic [TRACKS_PER_LANE*32-1:0] chk_target_before;
  logic [TDET_LATENCY-1:0] chk_enabled_line;

  always_ff @(posedge clk) begin
    chk_target_before <= stat_target;
    chk_enabled_line  <= {chk_enabled_line[TDET_LATENCY-2:0], chk_enabled};
  end

  always_comb begin
    chk_target   = '0;
    chk_expect_s = '0;
    chk_s_known  = 1'b0;
    if (32'(tdet_track) < TPL) begin
      chk_target = chk_target_before[32*tdet_track+:32];
      chk_s_known = chk_sent[tdet_track] >= 2;
      chk_expect_s = tap(tdet_bit, chk_target[7:0]) + tap(chk_hist[tdet_track][0], chk_target[15:8])
          + tap(chk_hist[tdet_track][1], chk_target[23:16]);
    end
  end

  // A track's sent count restarts with its enable, seen four cycles late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        chk_sent[t] <= 0;
        chk_hist[t] <= '0;
      end
    end else if (32'(tdet_track) < TPL) begin
      if (!chk_enabled_line[TDET_LATENCY-1]) begin
        chk_sent[tdet_track] <= 0;
      end else if (tdet_valid) begin
        if (chk_sent[tdet_track] < 2) chk_sent[tdet_track] <= chk_sent[tdet_track] + 1;
        chk_hist[tdet_track] <= {chk_hist[tdet_track][0], tdet_bit};
      end
    end
  end

  // Outputs are checked once four cycles have passed since reset ended, so
  // that every stage holds a word that entered after reset.
  int chk_age;
  always_ff @(posedge clk) begin
    if (!rst_n) chk_age <= 0;
    else if (chk_age < TDET_LATENCY + 1) chk_age <= chk_age + 1;
  end
  wire chk_live = chk_age > TDET_LATENCY;

  a_track_follows :
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> tdet_track == $past(
      eq_track, TDET_LATENCY
  ))
  else $error("tentative word left in the wrong slot");

  a_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> tdet_valid == $past(
      chk_expect_valid, TDET_LATENCY
  ))
  else $error("tentative word valid rule broken in slot %0d", tdet_track);

  a_sample_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_live && tdet_valid |-> tdet_y == $past(
      chk_expect_y, TDET_LATENCY
  ))
  else $error("tentative y is not the sample of step k - %0d", TDET_DELAY);

  a_flags_window :
  assert property (@(posedge clk) disable iff (!rst_n) chk_live && tdet_valid |-> tdet_flags == $past(
      chk_expect_flags, TDET_LATENCY
  ))
  else $error("tentative flags wrong in slot %0d", tdet_track);

  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !tdet_valid |-> !tdet_bit && tdet_y == '0 && tdet_s == '0 && tdet_flags == '0)
  else $error("invalid tentative word carries data");

  a_ideal_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live && tdet_valid && chk_s_known |-> tdet_s == chk_expect_s)
  else $error("tentative s does not follow the decided bits and target");

endmodule
